# the accuracy case with 50 bursts a point instead of 200: the short run of CI (top/accuracy_short).
# The four SNR points, N, M, offsets and linewidth are those of accuracy.py, whose 200-burst run is
# top/accuracy in make test-long; check_accuracy.py applies the same limits to both.
import importlib.util
import os

BURSTS_PER_POINT = 50

_spec = importlib.util.spec_from_file_location(
    "case_accuracy_base", os.path.join(os.path.dirname(os.path.abspath(__file__)), "accuracy.py"))
_base = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_base)
_base.BURSTS_PER_POINT = BURSTS_PER_POINT
build = _base.build
