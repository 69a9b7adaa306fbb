rtl/ool_cordic.v
rtl/ool_split_acc.v
rtl/ool_conj_products.v
rtl/ool_cell_router.v
rtl/ool_router_products.v
rtl/ool_pilot_history.v
rtl/ool_pass_seq.v
rtl/ool_interp.v
rtl/ool_fir.v
rtl/ool_noise_factor.v
rtl/ool_noise_est.v
rtl/ool_doppler.v
rtl/ool_cir_stage.v
rtl/ool_chan_est.v
