// DPI-C bridge from the testbench into the Python reference model.

#include <Python.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

// CALL BUFFERS
static int64_t *ag_args = NULL;
static size_t ag_nargs = 0;
static size_t ag_args_cap = 0;
static int64_t *ag_results = NULL;
static size_t ag_nresults = 0;
static size_t ag_results_cap = 0;
static PyObject *ag_module = NULL;

static void ag_report_python_error(const char *where) {
  fprintf(stderr, "ag_py_bridge: Python error in %s\n", where);
  if (PyErr_Occurred()) {
    PyErr_Print();
  }
  fflush(stderr);
}

// The module is loaded from the dv/dpi folder of the checkout and finds the
// model package itself, so the simulator needs no PYTHONPATH.
int ag_py_init(const char *root, const char *module) {
  char path[4096];
  PyObject *sys_path;
  PyObject *entry;

  if (ag_module != NULL) {
    return 0;
  }
  if (!Py_IsInitialized()) {
    Py_InitializeEx(0);
  }
  // The model lives in the source tree, which must stay free of caches.
  PySys_SetObject("dont_write_bytecode", Py_True);
  sys_path = PySys_GetObject("path");
  if (sys_path == NULL) {
    ag_report_python_error("sys.path");
    return -1;
  }
  snprintf(path, sizeof(path), "%s/dv/dpi", root);
  entry = PyUnicode_FromString(path);
  PyList_Insert(sys_path, 0, entry);
  Py_DECREF(entry);
  snprintf(path, sizeof(path), "%s/dv", root);
  entry = PyUnicode_FromString(path);
  PyList_Insert(sys_path, 0, entry);
  Py_DECREF(entry);

  ag_module = PyImport_ImportModule(module);
  if (ag_module == NULL) {
    ag_report_python_error("import");
    return -1;
  }
  return 0;
}

void ag_py_clear(void) { ag_nargs = 0; }

void ag_py_push(int64_t value) {
  if (ag_nargs == ag_args_cap) {
    ag_args_cap = ag_args_cap ? 2 * ag_args_cap : 1024;
    ag_args = (int64_t *)realloc(ag_args, ag_args_cap * sizeof(int64_t));
    if (ag_args == NULL) {
      fprintf(stderr, "ag_py_bridge: out of memory\n");
      exit(2);
    }
  }
  ag_args[ag_nargs++] = value;
}

// Looks up name in the bridge module, or "other.name" in another module of
// dv/dpi, which can reach the bridge's objects by importing it.
static PyObject *ag_function(const char *name) {
  const char *dot;
  PyObject *module;
  PyObject *function;
  char module_name[256];

  dot = strchr(name, '.');
  if (dot == NULL) {
    return PyObject_GetAttrString(ag_module, name);
  }
  if ((size_t)(dot - name) >= sizeof(module_name)) {
    return NULL;
  }
  memcpy(module_name, name, (size_t)(dot - name));
  module_name[dot - name] = '\0';
  module = PyImport_ImportModule(module_name);
  if (module == NULL) {
    return NULL;
  }
  function = PyObject_GetAttrString(module, dot + 1);
  Py_DECREF(module);
  return function;
}

// Calls module.name(args, text) with the pushed arguments as a list of ints.
// The function returns a sequence of ints, which is kept for ag_py_result.
// The return value is the number of results, or -1 after a Python error.
int ag_py_call(const char *name, const char *text) {
  PyObject *text_object;
  PyObject *function;
  PyObject *list;
  PyObject *result;
  PyObject *sequence;
  Py_ssize_t count;
  Py_ssize_t i;

  if (ag_module == NULL) {
    fprintf(stderr, "ag_py_bridge: %s called before a successful init\n", name);
    return -1;
  }
  function = ag_function(name);
  if (function == NULL) {
    ag_report_python_error(name);
    return -1;
  }
  list = PyList_New((Py_ssize_t)ag_nargs);
  for (i = 0; i < (Py_ssize_t)ag_nargs; i++) {
    PyList_SET_ITEM(list, i, PyLong_FromLongLong(ag_args[i]));
  }
  ag_nargs = 0;
  text_object = PyUnicode_FromString(text ? text : "");
  result = PyObject_CallFunctionObjArgs(function, list, text_object, NULL);
  Py_DECREF(text_object);
  Py_DECREF(list);
  Py_DECREF(function);
  if (result == NULL) {
    ag_report_python_error(name);
    return -1;
  }
  sequence = PySequence_Fast(result, "result is not a sequence");
  Py_DECREF(result);
  if (sequence == NULL) {
    ag_report_python_error(name);
    return -1;
  }
  count = PySequence_Fast_GET_SIZE(sequence);
  if ((size_t)count > ag_results_cap) {
    ag_results_cap = (size_t)count + 1024;
    ag_results = (int64_t *)realloc(ag_results, ag_results_cap * sizeof(int64_t));
    if (ag_results == NULL) {
      fprintf(stderr, "ag_py_bridge: out of memory\n");
      exit(2);
    }
  }
  for (i = 0; i < count; i++) {
    ag_results[i] = PyLong_AsLongLong(PySequence_Fast_GET_ITEM(sequence, i));
  }
  Py_DECREF(sequence);
  if (PyErr_Occurred()) {
    ag_report_python_error(name);
    return -1;
  }
  ag_nresults = (size_t)count;
  return (int)count;
}

int64_t ag_py_result(int index) {
  if (index < 0 || (size_t)index >= ag_nresults) {
    fprintf(stderr, "ag_py_bridge: result %d out of range (%zu)\n", index, ag_nresults);
    return 0;
  }
  return ag_results[index];
}

#ifdef __cplusplus
}
#endif
