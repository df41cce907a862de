[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_tick_timer_miter lnh_tick_timer.sv lnh_tick_timer_mutant.sv M090_miter.sv
prep -top lnh_tick_timer_miter

[files]
../../../rtl/common/lnh_tick_timer.sv
../../../build/equiv/M090/lnh_tick_timer_mutant.sv
M090_miter.sv
