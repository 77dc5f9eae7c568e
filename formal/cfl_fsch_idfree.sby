[tasks]
ids4
ids3

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
ids4: read_slang --top cfl_fsch_idfree_props -G COUNT=4 -G WIDTH=2 -f rtl/cfl.f formal/cfl_fsch_idfree_props.sv
ids3: read_slang --top cfl_fsch_idfree_props -G COUNT=3 -G WIDTH=2 -f rtl/cfl.f formal/cfl_fsch_idfree_props.sv
prep -top cfl_fsch_idfree_props

[files]
rtl ../rtl
formal/cfl_fsch_idfree_props.sv cfl_fsch_idfree_props.sv
