[tasks]
req5
req8

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
req5: read_slang --top cfl_cmd_arb_props -G REQUESTERS=5 -f rtl/cfl.f formal/cfl_cmd_arb_props.sv
req8: read_slang --top cfl_cmd_arb_props -G REQUESTERS=8 -f rtl/cfl.f formal/cfl_cmd_arb_props.sv
prep -top cfl_cmd_arb_props

[files]
rtl ../rtl
formal/cfl_cmd_arb_props.sv cfl_cmd_arb_props.sv
