rtl/ingress/pzl_ingress.sv
