-f rtl/dt_rx.f
-GP=4
-GFRAME_LEN=256
-GTRAIN_LEN=16
-GPILOT_GAP=8
