rtl/ool_acq_power.v
rtl/ool_acq_products.v
rtl/ool_acq_metric.v
rtl/ool_acq_guard.v
rtl/ool_acq_peak.v
rtl/ool_acq_score.v
rtl/ool_acq_search.v
rtl/ool_acq_phase.v
rtl/ool_acquisition.v
