// packages
rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
rtl/parser/pzl_parser_pkg.sv

// memories
rtl/mem/pzl_ram_1rw.sv
rtl/mem/pzl_ram_1r1w.sv

// ingress and control
rtl/ingress/pzl_ingress.sv
rtl/csr/pzl_csr_axil.sv
rtl/csr/pzl_csr_cmd.sv
rtl/csr/pzl_csr_init.sv
rtl/csr/pzl_csr_regs.sv
rtl/csr/pzl_csr_ring.sv
rtl/csr/pzl_csr.sv

// parser
rtl/parser/pzl_parser_select.sv
rtl/parser/pzl_parser_extract.sv
rtl/parser/pzl_parser_engine.sv
rtl/parser/pzl_parser_config.sv
rtl/parser/pzl_parser.sv

// stage
rtl/stage/pzl_stage_pkg.sv
rtl/stage/pzl_stage_cfg.sv
rtl/stage/pzl_key_xbar.sv
rtl/stage/pzl_hash.sv
rtl/stage/pzl_clear_defer.sv
rtl/stage/pzl_exact.sv
rtl/stage/pzl_select.sv
rtl/stage/pzl_action_fetch.sv
rtl/stage/pzl_vliw_alu.sv
rtl/stage/pzl_vliw_slot.sv
rtl/stage/pzl_vliw.sv
rtl/stage/pzl_tcam_bank.sv
rtl/stage/pzl_tcam_encoder.sv
rtl/stage/pzl_cont_read.sv
rtl/stage/pzl_ternary.sv
rtl/stage/pzl_gateway.sv
rtl/stage/pzl_salu_cell.sv
rtl/stage/pzl_salu.sv
rtl/stage/pzl_counter.sv
rtl/stage/pzl_meter_refill.sv
rtl/stage/pzl_meter_bucket.sv
rtl/stage/pzl_meter.sv
rtl/stage/pzl_stage_decode.sv
rtl/stage/pzl_stage_match.sv
rtl/stage/pzl_stage_action.sv
rtl/stage/pzl_stage_state.sv
rtl/stage/pzl_stage.sv

// deparser and digest
rtl/deparser/pzl_cont_select.sv
rtl/deparser/pzl_byte_merge.sv
rtl/deparser/pzl_merge_tree.sv
rtl/deparser/pzl_emit_pack.sv
rtl/deparser/pzl_deparser.sv
rtl/digest/pzl_fifo.sv
rtl/digest/pzl_digest_limiter.sv
rtl/digest/pzl_digest_build.sv
rtl/digest/pzl_digest_stream.sv
rtl/digest/pzl_digest.sv

// top
rtl/top/pzl_core.sv
rtl/top/pzl_top.sv
