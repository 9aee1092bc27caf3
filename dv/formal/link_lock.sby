[options]
mode prove
# Replay a counterexample in Yosys's simulator. The SMT replay of a 21-step trace
# had not finished after 15 minutes.
vcd_sim on

[engines]
abc pdr

[script]
read_slang -I . mt_tmr_reg.v mt_link_lock.v link_lock_harness.sv --top link_lock_harness
prep -top link_lock_harness

[files]
mt_defs.vh rtl/include/mt_defs.vh
mt_tmr_reg.v rtl/mt_tmr_reg.v
mt_link_lock.v rtl/mt_link_lock.v
link_lock_harness.sv dv/formal/link_lock_harness.sv
mt_link_lock_model.svh dv/checkers/mt_link_lock_model.svh
