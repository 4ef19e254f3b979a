"""WriteBackPtl at the top level: merged into an SLC hit, or a partial memory write on a miss."""

from hnf_common import ST_I, ST_UD
from test_flows_copy_backs import row_test

ROWS = {
    "write_back_ptl_hit": ("WriteBackPtl", "dirty", ST_UD),
    "write_back_ptl_hit_clean": ("WriteBackPtl", "clean", ST_UD),
    "write_back_ptl_miss": ("WriteBackPtl", "miss", ST_UD),
    "write_back_ptl_lost_line": ("WriteBackPtl", "clean", ST_I),
}

for _name, (_opcode, _slc, _state) in ROWS.items():
    globals()[_name] = row_test(_name, _opcode, _slc, _state, __name__)
