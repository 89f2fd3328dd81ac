# Import paths for the top-level tests

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import sim  # noqa: E402

sim.setup_path()
