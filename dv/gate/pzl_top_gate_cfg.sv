// the instance below tb.dut named by PZL_GATE_PATH comes from library gate
config pzl_top_gate_cfg;
  design work.tb;
  default liblist work;
  instance tb.dut.`PZL_GATE_PATH liblist gate;
endconfig
