[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f rtl/mt_conc.f strobe_harness.sv -G REGULAR=1 --top strobe_harness
cutpoint w:u_conc.link_deliver w:u_conc.link_tag w:u_conc.link_error w:u_conc.cfg_tag_offset w:u_conc.commit_fire
setattr -unset keep
opt_clean
prep -top strobe_harness

[files]
rtl
strobe_harness.sv dv/formal/strobe_harness.sv
