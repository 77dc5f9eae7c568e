[tasks]
aging3
aging8

[options]
timeout 300
mode prove
depth 4

[engines]
smtbmc yices

[script]
aging3: read_slang --top cfl_fsch_dieq_props -G AGING_W=3 -f rtl/cfl.f dv/checkers/cfl_fsch_dieq_aging.sv formal/cfl_fsch_dieq_props.sv
aging8: read_slang --top cfl_fsch_dieq_props -G AGING_W=8 -f rtl/cfl.f dv/checkers/cfl_fsch_dieq_aging.sv formal/cfl_fsch_dieq_props.sv
prep -top cfl_fsch_dieq_props

[files]
rtl ../rtl
dv/checkers/cfl_fsch_dieq_aging.sv ../dv/checkers/cfl_fsch_dieq_aging.sv
formal/cfl_fsch_dieq_props.sv cfl_fsch_dieq_props.sv
