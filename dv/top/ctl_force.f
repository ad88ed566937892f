-f ../sim_rx.f
ctl_force.vlt
