// the instance named by PZL_GATE_STAGE and PZL_GATE_INSTANCE comes from library gate
config pzl_top_gate_cfg;
  design work.tb;
  default liblist work;
  instance tb.dut.u_core.g_stage[`PZL_GATE_STAGE].`PZL_GATE_INSTANCE liblist gate;
endconfig
