rtl/csr/pzl_csr_axil.sv
rtl/csr/pzl_csr_regs.sv
rtl/csr/pzl_csr_ring.sv
rtl/csr/pzl_csr_cmd.sv
rtl/csr/pzl_csr_init.sv
rtl/csr/pzl_csr.sv
