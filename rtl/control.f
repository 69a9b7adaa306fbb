rtl/ool_tracking_mult.v
rtl/ool_tracking_edge.v
rtl/ool_tracking_window.v
rtl/ool_tracking_filter.v
rtl/ool_tracking_halfband.v
rtl/ool_tracking.v
rtl/ool_supervisor_seq.v
rtl/ool_supervisor_meta.v
rtl/ool_supervisor_branch.v
rtl/ool_supervisor_history.v
rtl/ool_supervisor.v
