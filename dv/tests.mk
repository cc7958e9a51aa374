# TEST.name := FILE_LIST TOP SEED [extra simulator arguments]
TEST.mem_1rw_flop := dv/unit/mem/ram_1rw.f tb_pzl_ram_1rw 1 -GWIDTH=100 -GDEPTH=300
TEST.mem_1rw_macro_128x64 := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 2 -GWIDTH=100 -GDEPTH=300
TEST.mem_1rw_macro_2048x39 := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 3 -GWIDTH=39 -GDEPTH=4096
TEST.mem_1rw_macro_256x256 := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 4 -GWIDTH=256 -GDEPTH=512
TEST.mem_1rw_macro_small := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 5 -GWIDTH=32 -GDEPTH=128
TEST.mem_1r1w_flop := dv/unit/mem/ram_1r1w.f tb_pzl_ram_1r1w 1 -GWIDTH=100 -GDEPTH=300
TEST.mem_1r1w_macro := dv/unit/mem/ram_1r1w_macro.f tb_pzl_ram_1r1w 2 -GWIDTH=100 -GDEPTH=300
TEST.mem_1r1w_macro_one_tile := dv/unit/mem/ram_1r1w_macro.f tb_pzl_ram_1r1w 3 -GWIDTH=64 -GDEPTH=128
TEST.ingress := dv/unit/ingress/pzl_ingress_tb.f pzl_ingress_tb 1
TEST.ingress_s2 := dv/unit/ingress/pzl_ingress_tb.f pzl_ingress_tb 2
TEST.ingress_egress := dv/unit/ingress/pzl_ingress_tb.f pzl_ingress_tb 1 -GDIRECTION=1
TEST.ingress_egress_s2 := dv/unit/ingress/pzl_ingress_tb.f pzl_ingress_tb 2 -GDIRECTION=1
TEST.csr := dv/unit/csr/pzl_csr_tb.f pzl_csr_tb 1
TEST.csr_s2 := dv/unit/csr/pzl_csr_tb.f pzl_csr_tb 2
TEST.deparser := dv/unit/deparser/tb_deparser.f tb 1
TEST.deparser_s2 := dv/unit/deparser/tb_deparser.f tb 2
TEST.digest := dv/unit/digest/tb_digest.f tb 1
TEST.digest_s2 := dv/unit/digest/tb_digest.f tb 2
TEST.model := dv/unit/model/tb_model.f tb_model 1
TEST.vliw := dv/unit/vliw/vliw.f tb 1 +seed=1
TEST.vliw_s2 := dv/unit/vliw/vliw.f tb 2 +seed=2
TEST.parser := dv/unit/parser/parser_tb.f tb 1 +seed=1
TEST.parser_s2 := dv/unit/parser/parser_tb.f tb 2 +seed=2
TEST.exact := dv/unit/exact/exact.f tb 1
TEST.exact_s2 := dv/unit/exact/exact.f tb 2
TEST.salu := dv/unit/salu/salu.f tb 1
TEST.salu_s2 := dv/unit/salu/salu.f tb 2
TEST.ternary := dv/unit/ternary/ternary.f tb 1
TEST.ternary_s2 := dv/unit/ternary/ternary.f tb 2
TEST.meter := dv/unit/meter/meter.f tb 1
TEST.meter_s2 := dv/unit/meter/meter.f tb 2
TEST.counter := dv/unit/counter/counter.f tb 1
TEST.counter_s2 := dv/unit/counter/counter.f tb 2
TEST.gateway := dv/unit/gateway/gateway.f tb 1
TEST.gateway_s2 := dv/unit/gateway/gateway.f tb 2
TEST.select := dv/unit/select/select.f tb 1 +seed=1
TEST.select_s2 := dv/unit/select/select.f tb 2 +seed=2
TEST.layout := dv/unit/layout/layout.f tb 1

# top-level tests at their full lengths
TOP_FILES := dv/tb/top_tb.f
TEST.top_l2l3 := $(TOP_FILES) tb 1 -initreg random:1 +TEST=l2l3 +seed=1
TEST.top_deep_parse := $(TOP_FILES) tb 1 -initreg random:1 +TEST=deep_parse +seed=1
TEST.top_short := $(TOP_FILES) tb 1 -initreg random:1 +TEST=short +seed=1
TEST.top_parse_errors := $(TOP_FILES) tb 1 -initreg random:1 +TEST=parse_errors +seed=1
TEST.top_hdr_violation := $(TOP_FILES) tb 1 -initreg random:1 +TEST=hdr_violation +seed=1
TEST.top_tm_backpressure := $(TOP_FILES) tb 1 -initreg random:1 +TEST=tm_backpressure +seed=1
TEST.top_table_update := $(TOP_FILES) tb 1 -initreg random:1 +TEST=table_update +seed=1
TEST.top_reads := $(TOP_FILES) tb 1 -initreg random:1 +TEST=reads +seed=1
TEST.top_reset := $(TOP_FILES) tb 1 -initreg random:1 +TEST=reset +seed=1
TEST.top_reset_2state := $(TOP_FILES) tb 6 --two-state=random:6 --two-state-module pzl_top +TEST=reset +seed=6
TEST.top_flip := $(TOP_FILES) tb 1 -initreg random:1 +TEST=flip +seed=1
TEST.top_throughput := $(TOP_FILES) tb 1 -initreg random:1 +TEST=throughput +seed=1
TEST.top_latency := $(TOP_FILES) tb 1 -initreg random:1 +TEST=latency +seed=1
TEST.top_cases := $(TOP_FILES) tb 1 -initreg random:1 +TEST=cases +seed=1
TEST.top_l2l3_s2 := $(TOP_FILES) tb 2 --two-state=random:5 --two-state-module pzl_top +TEST=l2l3 +seed=2
TEST.top_salu_throughput := $(TOP_FILES) tb 1 -initreg random:1 +TEST=salu_throughput +seed=1
TEST.top_salu_distances := $(TOP_FILES) tb 1 -initreg random:1 +TEST=salu_distances +seed=1
TEST.top_salu_distances_s2 := $(TOP_FILES) tb 2 -initreg random:2 +TEST=salu_distances +seed=2
TEST.top_salu_ctrl_race := $(TOP_FILES) tb 1 -initreg random:1 +TEST=salu_ctrl_race +seed=1
TEST.top_counters_meters := $(TOP_FILES) tb 1 -initreg random:1 +TEST=counters_meters +seed=1
TEST.top_stateful_idle := $(TOP_FILES) tb 1 -initreg random:1 +TEST=stateful_idle +seed=1
TEST.top_ternary := $(TOP_FILES) tb 1 -initreg random:1 +TEST=ternary +seed=1
TEST.top_ternary_commit := $(TOP_FILES) tb 1 -initreg random:1 +TEST=ternary_commit +seed=1
TEST.top_gateway := $(TOP_FILES) tb 1 -initreg random:1 +TEST=gateway +seed=1
TEST.top_dependencies := $(TOP_FILES) tb 1 -initreg random:1 +TEST=dependencies +seed=1
TEST.top_dep_refused := $(TOP_FILES) tb 1 -initreg random:1 +TEST=dep_refused +seed=1
TEST.top_random_program_s1 := $(TOP_FILES) tb 11 -initreg random:11 +TEST=random_program +seed=11 +max_cycles=3000000
TEST.top_random_program_s2 := $(TOP_FILES) tb 12 -initreg random:12 +TEST=random_program +seed=12 +max_cycles=3000000
TEST.top_random_program_s3 := $(TOP_FILES) tb 13 -initreg random:13 +TEST=random_program +seed=13 +max_cycles=3000000
TEST.top_random_program_s4 := $(TOP_FILES) tb 14 -initreg random:14 +TEST=random_program +seed=14 +max_cycles=3000000
TEST.top_reset_traffic := $(TOP_FILES) tb 21 -initreg random:21 +TEST=reset_traffic +seed=21
TEST.top_reset_traffic_s2 := $(TOP_FILES) tb 22 -initreg random:22 +TEST=reset_traffic +seed=22
TEST.top_errors := $(TOP_FILES) tb 1 -initreg random:1 +TEST=errors +seed=1
TEST.top_parser_rewrite := $(TOP_FILES) tb 31 -initreg random:31 +TEST=parser_rewrite +seed=31
TEST.top_parser_rewrite_s2 := $(TOP_FILES) tb 32 -initreg random:32 +TEST=parser_rewrite +seed=32
TEST.top_sat_refused := $(TOP_FILES) tb 41 -initreg random:41 +TEST=err_saturation +sat=refused +seed=41 +max_cycles=400000
TEST.top_sat_unclaimed := $(TOP_FILES) tb 42 -initreg random:42 +TEST=err_saturation +sat=unclaimed +seed=42 +max_cycles=600000
TEST.top_sat_bad_cmd := $(TOP_FILES) tb 43 -initreg random:43 +TEST=err_saturation +sat=bad_cmd +seed=43 +max_cycles=400000
TEST.top_sat_ports := $(TOP_FILES) tb 44 -initreg random:44 +TEST=err_saturation +sat=credit_ovf,bad_hdr,bad_access +seed=44 +max_cycles=600000
TEST.top_err_clear_race := $(TOP_FILES) tb 45 -initreg random:45 +TEST=err_clear_race +seed=45
TEST.top_setting_change := $(TOP_FILES) tb 46 -initreg random:46 +TEST=setting_change +seed=46
TEST.top_table_bounds := $(TOP_FILES) tb 51 -initreg random:51 +TEST=table_bounds +seed=51
TEST.top_write_order := $(TOP_FILES) tb 61 -initreg random:61 +TEST=write_order +seed=61
TEST.top_control_status := $(TOP_FILES) tb 62 -initreg random:62 +TEST=control_status +seed=62
TEST.top_ring_free_order := $(TOP_FILES) tb 63 -initreg random:63 +TEST=ring_free_order +seed=63
TEST.top_digest_drops := $(TOP_FILES) tb 64 -initreg random:64 +TEST=digest_drops +seed=64
TEST.top_digest_head := $(TOP_FILES) tb 68 -initreg random:68 +TEST=digest_head +seed=68
TEST.top_reentry := $(TOP_FILES) tb 65 -initreg random:65 +TEST=reentry +seed=65
TEST.top_reentry_clear := $(TOP_FILES) tb 66 -initreg random:66 +TEST=reentry_clear +seed=66
TEST.top_clear_lost := $(TOP_FILES) tb 67 -initreg random:67 +TEST=clear_lost +seed=67
TEST.top_table_meet := $(TOP_FILES) tb 1 -initreg random:1 +TEST=table_meet +seed=1 +max_cycles=32000
TEST.top_spec_timing := $(TOP_FILES) tb 71 -initreg random:71 +TEST=spec_timing +seed=71
TEST.top_spec_rules := $(TOP_FILES) tb 72 -initreg random:72 +TEST=spec_rules +seed=72
TEST.top_ternary_flip := $(TOP_FILES) tb 73 -initreg random:73 +TEST=ternary_flip +seed=73
TEST.top_held_release := $(TOP_FILES) tb 74 -initreg random:74 +TEST=held_release +seed=74
TEST.top_ternary_edges := $(TOP_FILES) tb 75 -initreg random:75 +TEST=ternary_edges +seed=75
TEST.top_live_timing := $(TOP_FILES) tb 76 -initreg random:76 +TEST=live_timing +seed=76
TEST.top_reset_ring := $(TOP_FILES) tb 77 -initreg random:77 +TEST=reset_ring +seed=77 +max_cycles=10000

# the formal checkers of dv/sva bound into the whole top, for every test above
TOP_SVA_FILES := dv/tb/top_sva_tb.f
TOP_FULL_TESTS := $(patsubst TEST.%,%,$(filter TEST.top_%,$(.VARIABLES)))
$(foreach t,$(TOP_FULL_TESTS),$(eval TEST.$(t)_sva := $(TOP_SVA_FILES) $(wordlist 2,$(words $(TEST.$(t))),$(TEST.$(t)))))

# egress top-level tests, on the egress bench, defined after the list above so that
# they get no copy with the ingress checkers bound
EGRESS_FILES := dv/tb/egress_tb.f
TEST.top_egress_reset := $(EGRESS_FILES) tb 81 -initreg random:81 +TEST=egress_reset +seed=81
TEST.top_egress_reset_2state := $(EGRESS_FILES) tb 87 --two-state=random:87 --two-state-module pzl_egress_top +TEST=egress_reset +seed=87
TEST.top_egress_reset_ring := $(EGRESS_FILES) tb 88 -initreg random:88 +TEST=reset_ring +seed=88 +max_cycles=10000

# ingress, TM model and egress joined, on the system bench; the long form wraps the time stamps
SYSTEM_FILES := dv/tb/system/system_tb.f
TEST.top_system := $(SYSTEM_FILES) tb 85 -initreg random:85 +seed=85 +packets=300 +max_cycles=120000
TEST.top_system_long := $(SYSTEM_FILES) tb 86 -initreg random:86 +seed=86 +packets=4000 +time_wrap +max_cycles=1500000
TEST.top_egress := $(EGRESS_FILES) tb 82 -initreg random:82 +TEST=egress +seed=82

# Top-level tests at a CI length: the same test and seed with less traffic or fewer
# repetitions of a check, every kind of check of the full test, and a watchdog near
# twice the length
TEST.top_l2l3_ci := $(TEST.top_l2l3) +packets=1500 +sel_ci +max_cycles=60000
TEST.top_deep_parse_ci := $(TEST.top_deep_parse) +packets=1200 +max_cycles=60000
TEST.top_errors_ci := $(TEST.top_errors) +no_saturation +short_unclaimed +max_cycles=110000
TEST.top_random_program_ci := $(subst +max_cycles=3000000,,$(TEST.top_random_program_s1)) +rp_packets=250 +rp_fill=25 +max_cycles=120000
TEST.top_random_program_ci_s3 := $(subst +max_cycles=3000000,,$(TEST.top_random_program_s3)) +rp_packets=250 +rp_fill=25 +max_cycles=120000
TEST.top_reset_traffic_ci := $(TEST.top_reset_traffic) +rp_packets=200 +short_readback +max_cycles=250000
TEST.top_parser_rewrite_ci := $(TEST.top_parser_rewrite) +rw_commits=60 +rw_emit_writes=30 +rw_each_kind +max_cycles=60000
TEST.top_ternary_flip_ci := $(TEST.top_ternary_flip) +tf_flips=8 +tf_end_packets=100 +max_cycles=45000
TEST.top_l2l3_ci_sva := $(TOP_SVA_FILES) $(wordlist 2,$(words $(TEST.top_l2l3_ci)),$(TEST.top_l2l3_ci))

# make test: every unit bench, the CI list's top-level tests at one seed and CI length, the target
# tests at their full figures, and one test with the formal checkers bound
UNIT_TESTS := $(filter-out top_%,$(patsubst TEST.%,%,$(filter TEST.%,$(.VARIABLES))))
CI_TESTS := $(UNIT_TESTS) \
  top_throughput top_salu_throughput top_latency top_dependencies top_ternary_commit \
  top_l2l3_ci top_deep_parse_ci top_short top_parse_errors top_hdr_violation \
  top_tm_backpressure top_table_update top_reads top_reset top_flip top_cases \
  top_ternary top_gateway top_dep_refused top_salu_distances top_salu_ctrl_race \
  top_counters_meters top_stateful_idle top_random_program_ci_s3 top_reset_traffic_ci \
  top_errors_ci top_parser_rewrite_ci top_err_clear_race top_setting_change top_table_bounds \
  top_table_meet top_ternary_flip_ci top_l2l3_ci_sva top_egress_reset top_egress top_system \
  top_reset_ring

# make coverage: every unit bench and the top-level tests of the CI list that, together,
# hit every line, branch and cover point that the whole CI list hits in Verilator. The
# system test carries the egress top. The other top-level tests of the CI list run in
# Verilator in make vl-test.
COV_TESTS := $(UNIT_TESTS) \
  top_l2l3_ci top_stateful_idle top_table_meet top_deep_parse_ci top_salu_ctrl_race top_flip \
  top_tm_backpressure top_table_update top_counters_meters top_ternary_flip_ci top_system
