def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long run kept out of the default CI set (make test-slow runs it)")
