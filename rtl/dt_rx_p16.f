-f rtl/dt_rx.f
-GP=16
