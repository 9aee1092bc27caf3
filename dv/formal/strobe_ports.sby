[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f rtl/mt_conc.f strobe_ports_harness.sv mt_formal_strobe_port_checker.sv --top strobe_ports_harness
cutpoint w:u_conc.link_deliver w:u_conc.link_tag w:u_conc.link_error w:u_conc.cfg_tag_offset w:u_conc.commit_fire
setattr -unset keep
opt_clean
prep -top strobe_ports_harness

[files]
rtl
strobe_ports_harness.sv dv/formal/strobe_ports_harness.sv
mt_formal_strobe_port_checker.sv dv/checkers/mt_formal_strobe_port_checker.sv
