import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "lib"))
from branch_cost import check, report  # noqa: E402,F401
