[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pzl_phv_pkg.sv pzl_pkg.sv pzl_cfg_pkg.sv pzl_select.sv pzl_select_sva.sv pzl_select_formal.sv --top pzl_select_formal
prep -top pzl_select_formal

[files]
rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
rtl/stage/pzl_select.sv
dv/sva/pzl_select_sva.sv
formal/pzl_select_formal.sv
