[tasks]
prove

[options]
timeout 300
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top cfl_hmap_export_props -f rtl/cfl.f formal/cfl_hmap_export_props.sv
prep -top cfl_hmap_export_props

[files]
rtl ../rtl
formal/cfl_hmap_export_props.sv cfl_hmap_export_props.sv
