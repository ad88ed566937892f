[tasks]
adapt
freq
monitor
seq_fields
timing
regs_lanes16
regs_lanes4

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc yices

[script]
adapt: read_slang --top pkd_ctrl_adapt_equiv pkd_defines.vh ref_pkd_ctrl_adapt.v pkd_ctrl_block.v pkd_ctrl_adapt.v pkd_ctrl_adapt_equiv.sv
adapt: prep -top pkd_ctrl_adapt_equiv
freq: read_slang --top pkd_ctrl_freq_equiv pkd_defines.vh ref_pkd_ctrl_freq.v pkd_ctrl_block.v pkd_ctrl_freq.v pkd_ctrl_freq_equiv.sv
freq: prep -top pkd_ctrl_freq_equiv
monitor: read_slang --top pkd_ctrl_monitor_equiv pkd_defines.vh ref_pkd_ctrl_monitor.v pkd_ctrl_block.v pkd_ctrl_monitor.v pkd_ctrl_monitor_equiv.sv
monitor: prep -top pkd_ctrl_monitor_equiv
seq_fields: read_slang --top pkd_ctrl_seq_fields_equiv pkd_defines.vh ref_pkd_ctrl_seq_fields.v pkd_ctrl_block.v pkd_ctrl_seq_fields.v pkd_ctrl_seq_fields_equiv.sv
seq_fields: prep -top pkd_ctrl_seq_fields_equiv
timing: read_slang --top pkd_ctrl_timing_equiv pkd_defines.vh ref_pkd_ctrl_timing.v pkd_ctrl_block.v pkd_ctrl_timing.v pkd_ctrl_timing_equiv.sv
timing: prep -top pkd_ctrl_timing_equiv
regs_lanes16: read_slang -G LANES=16 --top pkd_ctrl_regs_equiv pkd_defines.vh ref_pkd_ctrl_regs.v ref_pkd_ctrl_adapt.v ref_pkd_ctrl_freq.v ref_pkd_ctrl_monitor.v ref_pkd_ctrl_seq_fields.v ref_pkd_ctrl_timing.v ref_pkd_ctrl_counters.v ref_pkd_ctrl_irq.v pkd_ctrl_regs.v pkd_ctrl_block.v pkd_ctrl_adapt.v pkd_ctrl_freq.v pkd_ctrl_monitor.v pkd_ctrl_seq_fields.v pkd_ctrl_timing.v pkd_ctrl_counters.v pkd_ctrl_irq.v pkd_ctrl_regs_equiv.sv
regs_lanes16: prep -top pkd_ctrl_regs_equiv
regs_lanes4: read_slang -G LANES=4 --top pkd_ctrl_regs_equiv pkd_defines.vh ref_pkd_ctrl_regs.v ref_pkd_ctrl_adapt.v ref_pkd_ctrl_freq.v ref_pkd_ctrl_monitor.v ref_pkd_ctrl_seq_fields.v ref_pkd_ctrl_timing.v ref_pkd_ctrl_counters.v ref_pkd_ctrl_irq.v pkd_ctrl_regs.v pkd_ctrl_block.v pkd_ctrl_adapt.v pkd_ctrl_freq.v pkd_ctrl_monitor.v pkd_ctrl_seq_fields.v pkd_ctrl_timing.v pkd_ctrl_counters.v pkd_ctrl_irq.v pkd_ctrl_regs_equiv.sv
regs_lanes4: prep -top pkd_ctrl_regs_equiv
flatten
opt_clean

[files]
../../rtl/pkd_defines.vh
../../rtl/pkd_ctrl_regs.v
../../rtl/pkd_ctrl_block.v
../../rtl/pkd_ctrl_adapt.v
../../rtl/pkd_ctrl_freq.v
../../rtl/pkd_ctrl_monitor.v
../../rtl/pkd_ctrl_seq_fields.v
../../rtl/pkd_ctrl_timing.v
../../rtl/pkd_ctrl_counters.v
../../rtl/pkd_ctrl_irq.v
../../build/equiv/ref_pkd_ctrl_regs.v
../../build/equiv/ref_pkd_ctrl_adapt.v
../../build/equiv/ref_pkd_ctrl_freq.v
../../build/equiv/ref_pkd_ctrl_monitor.v
../../build/equiv/ref_pkd_ctrl_seq_fields.v
../../build/equiv/ref_pkd_ctrl_timing.v
../../build/equiv/ref_pkd_ctrl_counters.v
../../build/equiv/ref_pkd_ctrl_irq.v
../../build/equiv/pkd_ctrl_adapt_equiv.sv
../../build/equiv/pkd_ctrl_freq_equiv.sv
../../build/equiv/pkd_ctrl_monitor_equiv.sv
../../build/equiv/pkd_ctrl_seq_fields_equiv.sv
../../build/equiv/pkd_ctrl_timing_equiv.sv
../../build/equiv/pkd_ctrl_regs_equiv.sv
