-f ../sim_rx.f
store_loss.vlt
