import os

# The top-level tests join the default run once gsk_top is assembled.
collect_ignore = [] if os.environ.get("GSK_TOP_TESTS") == "1" else ["test_top.py"]
