# Clock reconvergence pessimism removal stays off. With it on, OpenSTA keeps
# a separate arrival for every latch of the latch register files and for
# every path behind them, which makes each timing update of repair_timing
# about ten times slower. The flow applies no derating, so the credit it
# would give is zero and every slack is unchanged.
set ::sta_crpr_enabled 0
