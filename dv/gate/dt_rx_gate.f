build/gate/dt_rx_p4.v
