+define+CHAN_EST_8K
-f dv/unit/chan_est/files.f
