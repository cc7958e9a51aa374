export DESIGN_NAME = pzl_csr
