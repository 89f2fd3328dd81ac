# Grouping of tests for parallel runs

import pytest


def pytest_collection_modifyitems(items):
    # Keep the fold tests on one worker, because their build folder has no lock
    for item in items:
        if item.path.parent.name == "fold":
            item.add_marker(pytest.mark.xdist_group("fold"))
