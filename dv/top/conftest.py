"""Marker of the top-level tests."""


def pytest_configure(config):
    config.addinivalue_line("markers", "top: top-level test of kn_top (needs the RTL)")
