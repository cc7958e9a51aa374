[options]
mode prove
depth 6
timeout 180

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pzl_phv_pkg.sv pzl_pkg.sv pzl_ingress.sv pzl_ingress_sva.sv pzl_ingress_formal.sv --top pzl_ingress_formal -G DIRECTION=pzl_pkg::DIR_EGRESS
prep -top pzl_ingress_formal

[files]
rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/ingress/pzl_ingress.sv
dv/sva/pzl_ingress_sva.sv
formal/pzl_ingress_formal.sv
