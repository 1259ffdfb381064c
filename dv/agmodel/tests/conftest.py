def pytest_configure(config):
    config.addinivalue_line(
        "markers", "target: measures a figure of the customer's requirements (make target runs)"
    )
