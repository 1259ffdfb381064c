// PYTHON BRIDGE
import "DPI-C" function int ag_py_init(
  input string root,
  input string module_name
);
import "DPI-C" function void ag_py_clear();
import "DPI-C" function void ag_py_push(input longint value);
import "DPI-C" function int ag_py_call(
  input string name,
  input string text
);
import "DPI-C" function longint ag_py_result(input int index);

typedef longint ag_vec_t[$];

class ag_py;
  static bit ready;
  static bit failed;

  static function bit init();
    string root;
    if (ready) return 1'b1;
    if (failed) return 1'b0;
    if (!$value$plusargs("ROOT=%s", root)) root = ".";
    if (ag_py_init(root, "ag_tb_bridge") != 0) begin
      failed = 1'b1;
      return 1'b0;
    end
    ready = 1'b1;
    return 1'b1;
  endfunction

  // A failed call leaves ok low and an empty result; the caller reports it.
  static function ag_vec_t call(string name, ag_vec_t args, ref bit ok, input string text = "");
    ag_vec_t result;
    int count;
    ok = 1'b0;
    if (!init()) return result;
    ag_py_clear();
    foreach (args[i]) ag_py_push(args[i]);
    count = ag_py_call(name, text);
    if (count < 0) return result;
    for (int i = 0; i < count; i++) result.push_back(ag_py_result(i));
    ok = 1'b1;
    return result;
  endfunction
endclass

// Small xorshift generator, so per-cycle choices stay cheap and repeatable.
class ag_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 64'h1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in [0, range)
  function int unsigned below(int unsigned range);
    if (range == 0) return 0;
    return int'((next() >> 16) % range);
  endfunction

  // true with probability permille / 1000
  function bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction
endclass

// COVER POINTS, counted by name and listed at the end of a test
typedef string ag_names_t[$];

class ag_cover;
  static longint hits[string];

  static function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function longint count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  // true if any of the names, separated by "|", was hit
  static function bit reached(string names);
    int start;
    start = 0;
    for (int i = 0; i <= names.len(); i++) begin
      if (i < names.len() && names[i] != "|") continue;
      if (count(names.substr(start, i - 1)) > 0) return 1'b1;
      start = i + 1;
    end
    return 1'b0;
  endfunction

  static function void report();
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction
endclass
