"""Marker of the top-level tests."""


def pytest_configure(config):
    config.addinivalue_line("markers", "top: top-level test of kn_top (needs the RTL)")
    config.addinivalue_line("markers", "full: top-level test at the full size (10 ports, 16 slices)")
