-f rtl/lib.f
-f rtl/frontend.f
-f rtl/fft.f
-f rtl/acq.f
-f rtl/control.f
-f rtl/chan_est.f
-f rtl/backend.f
-f rtl/host.f
-f rtl/cascade.f
rtl/ool_top.v
