`include "test_regs.svh"
`include "test_admin.svh"
`include "test_io.svh"
`include "test_errors.svh"
`include "test_msix.svh"
`include "test_queues.svh"
`include "test_perf.svh"
`include "test_pi.svh"
`include "test_reset.svh"
`include "test_arb.svh"
`include "test_mutant_kills.svh"
`include "test_format.svh"
`include "test_meet.svh"
`include "test_reset_meet.svh"
`include "test_config.svh"
`include "test_doorbell.svh"
`include "test_shutdown_cancel.svh"
`include "test_sgl.svh"
`include "test_sgl_prec.svh"
`include "test_mbox_smoke.svh"
`include "test_err.svh"
`include "test_mbox.svh"
`include "test_mbox_xfer_init.svh"
`include "test_reset_enable.svh"
`include "test_model.svh"
`include "test_err_log.svh"
`include "test_abort_sgl.svh"
`include "test_err_fields.svh"
`include "test_bind.svh"
`include "test_bind_stress.svh"
`include "test_cover_close.svh"
`include "test_walk.svh"
`include "test_pi64.svh"
`include "test_pi64_smoke.svh"
`include "test_pi64_err.svh"
`include "test_pi64_rules.svh"
`include "test_dsm.svh"
`include "test_dsm_sys.svh"
`include "test_zone.svh"
`include "test_zone_checks.svh"
`include "test_zone_timing.svh"
`include "test_zone_smoke.svh"
`include "test_zone_sys.svh"
`include "test_fail_order.svh"
`include "test_sgl_cancel.svh"
`include "test_list_grant.svh"
`include "test_sgl_later.svh"
`include "test_reset_port.svh"

// TEST SELECTION
initial begin
  host_rng = new(plusarg_int("seed", 1), 1);
  verbose  = $test$plusargs("verbose");
  if (!$value$plusargs("test=%s", test_name)) test_name = "io_basic";
  $display("tb: test %s seed %0d NumIoq %0d NumIoCtx %0d NumVec %0d NumNs %0d", test_name,
           plusarg_int("seed", 1), NumIoq, NumIoCtx, NumVec, NumNs);
  // Each test runs in a process of its own, which Verilator builds as a
  // function of its own. Called in place, every test and every helper it
  // expands would land in one function that takes far longer to compile.
  // verilog_format: off
  case (test_name)
    "reg_reset": fork test_reg_reset(); join
    "mbox_fwd": fork test_mbox_fwd(); join
    "mbox_xfer": fork test_mbox_xfer(); join
    "reg_access": fork test_reg_access(); join
    "enable_disable": fork test_enable_disable(); join
    "admin_queues": fork test_admin_queues(); join
    "features": fork test_features(); join
    "io_basic": fork test_io_basic(0); join
    "io_basic_4k": fork test_io_basic(1); join
    "io_prp": fork test_io_prp(); join
    "io_other": fork test_io_other(); join
    "io_errors": fork test_io_errors(); join
    "io_random": fork test_io_random(); join
    "cq_wrap": fork test_cq_wrap(); join
    "slverr_data": fork test_slverr_data(); join
    "list_err_read", "slverr_list_read": fork test_list_err(0); join
    "list_err_write", "slverr_list_write": fork test_list_err(1); join
    "slverr_fetch": fork test_slverr_fatal(0); join
    "slverr_cqe": fork test_slverr_fatal(1); join
    "media_errors": fork test_media_errors(); join
    "msix": fork test_msix(); join
    "sq_full_head", "sq_full": fork test_sq_full_head(); join
    "cq_unreaped": fork test_cq_unreaped(); join
    "perf_latency": fork test_perf_latency(); join
    "perf_read": fork test_perf_stream(0, 0); join
    "perf_write": fork test_perf_stream(1, 0); join
    "perf_read_pi": fork test_perf_stream(0, 1); join
    "perf_write_pi": fork test_perf_stream(1, 1); join
    "pi_type1": fork test_pi(1); join
    "pi_type2": fork test_pi(2); join
    "pi_type3": fork test_pi(3); join
    "pi_corner": fork test_pi_corner(); join
    "cc_reset_traffic": fork test_cc_reset_traffic(); join
    "block_reset": fork test_block_reset(); join
    "shutdown": fork test_shutdown(); join
    "io_wrr": fork test_io_wrr(); join
    "msix_coalesce": fork test_msix_coalesce(); join
    "sq_delete_full": fork test_sq_delete_full(); join
    "shutdown_delete_sq": fork test_shutdown_delete_sq(); join
    "stage_starvation": fork test_stage_starvation(); join
    "reset_first_access": fork test_reset_first_access(); join
    "queue_16m_cross": fork test_queue_16m_cross(); join
    "fetch_rr_group": fork test_fetch_rr_group(); join
    "be_flush_fields": fork test_be_flush_fields(); join
    "be_io_fields": fork test_be_io_fields(); join
    "chan_reload": fork test_chan_reload(); join
    "sgl_meta_page_end": fork test_sgl_meta_page_end(); join
    "ns_format_sweep": fork test_ns_format_sweep(); join
    "meet_sq_doorbell": fork test_meet_sq_doorbell(); join
    "meet_cq_doorbell": fork test_meet_cq_doorbell(); join
    "meet_msix_table": fork test_meet_msix_table(); join
    "meet_msix_function": fork test_meet_msix_function(); join
    "meet_delete_sq": fork test_meet_delete_sq(); join
    "reset_cc_sweep": fork test_reset_cc_sweep(); join
    "reset_rst_hold": fork test_reset_rst_hold(); join
    "reset_shutdown_idle": fork test_reset_shutdown_idle(); join
    "payload_sizes": fork test_payload_sizes(); join
    "ns_table": fork test_ns_table(); join
    "doorbell_invalid": fork test_doorbell_invalid(); join
    "shutdown_cancel": fork test_shutdown_cancel(); join
    "sgl_types": fork test_sgl_types(); join
    "sgl_chain_pages": fork test_sgl_chain_pages(); join
    "sgl_bucket": fork test_sgl_bucket(); join
    "sgl_meta": fork test_sgl_meta(); join
    "sgl_err_read": fork test_sgl_errors(0); join
    "sgl_err_write": fork test_sgl_errors(1); join
    "sgl_random": fork test_sgl_random(); join
    "sgl_err_random": fork test_sgl_err_random(); join
    "sgl_tiny": fork test_sgl_tiny(); join
    "sgl_data_window": fork test_sgl_data_window(); join
    "sgl_cc_reset": fork test_sgl_cc_reset(); join
    "sgl_r3": fork test_sgl_r3(); join
    "sgl_prec": fork test_sgl_prec(); join
    "perf_sgl_read": fork test_perf_sgl(0); join
    "perf_sgl_write": fork test_perf_sgl(1); join
    "abort_states": fork test_abort_states(); join
    "abort_limit": fork test_abort_limit(); join
    "abort_admin": fork test_abort_admin(); join
    "abort_meet": fork test_abort_meet(); join
    "abort_delete_sq": fork test_abort_delete_sq(); join
    "abort_write_cancel": fork test_abort_write_cancel(); join
    "aer_limit": fork test_aer_limit(); join
    "aer_doorbell": fork test_aer_doorbell(); join
    "aer_firmware": fork test_aer_firmware(); join
    "aer_admin_cq": fork test_aer_admin_cq(); join
    "shutdown_err": fork test_shutdown_err(); join
    "error_log": fork test_error_log(); join
    "err_reset": fork test_err_reset(); join
    "mbox_identify": fork test_mbox_identify(); join
    "mbox_get_log": fork test_mbox_get_log(); join
    "mbox_h2c": fork test_mbox_h2c(); join
    "mbox_h2c_sgl": fork test_mbox_h2c_sgl(); join
    "mbox_xfer_split": fork test_mbox_xfer_split(); join
    "mbox_xfer_slverr": fork test_mbox_xfer_slverr(); join
    "mbox_out_of_order": fork test_mbox_out_of_order(); join
    "mbox_fwd_stall": fork test_mbox_fwd_stall(); join
    "mbox_irq": fork test_mbox_irq(); join
    "mbox_ack_timeout": fork test_mbox_ack_timeout(); join
    "mbox_reset_late": fork test_mbox_reset_late(); join
    "mbox_block_reset": fork test_mbox_block_reset(); join
    "mbox_shutdown": fork test_mbox_shutdown(); join
    "meet_fw_cpl_reset": fork test_meet_fw_cpl_reset(); join
    "meet_fw_cpl_delete_sq": fork test_meet_fw_cpl_delete_sq(); join
    "meet_fw_xfer_reset": fork test_meet_fw_xfer_reset(); join
    "mbox_xfer_init": fork test_mbox_xfer_init(); join
    "reset_enable_early": fork test_reset_enable_early(); join
    "msix_window_edges": fork test_msix_window_edges(); join
    "error_log_fields": fork test_error_log_fields(); join
    "batch_head": fork test_batch_head(); join
    "cqe_after_data": fork test_cqe_after_data(); join
    "reset_admin_cq_full": fork test_reset_admin_cq_full(); join
    "error_log_random": fork test_error_log_random(); join
    "abort_sgl": fork test_abort_sgl(); join
    "sgl_rst_n": fork test_sgl_rst_n(); join
    "abort_write_cancel_pool": fork test_abort_write_cancel_pool(); join
    "abort_sgl_meet": fork test_abort_sgl_meet(); join
    "perf_short": fork test_perf_short(); join
    "chan_list_err": fork test_chan_list_err(); join
    "abort_after_mbox": fork test_abort_after_mbox(); join
    "bind_stress_reset": fork test_bind_stress_reset(); join
    "bind_stress_abort": fork test_bind_stress_abort(); join
    "bind_stress_mbox": fork test_bind_stress_mbox(); join
    "bind_stress_delete": fork test_bind_stress_delete(); join
    "bind_stress_mix": fork test_bind_stress_mix(); join
    "aer_grant_race": fork test_aer_grant_race(); join
    "opcode_formats": fork test_opcode_formats(); join
    "compare_layouts": fork test_compare_layouts(); join
    "wrap_large": fork test_wrap_large(); join
    "msix_states": fork test_msix_states(); join
    "admin_fw_abort": fork test_admin_fw_abort(); join
    "walk_w1_write": fork test_walk_w1_write(); join
    "walk_w1_read": fork test_walk_w1_read(); join
    "walk_w2_r3_held": fork test_walk_w2_r3_held(); join
    "walk_w2_many": fork test_walk_w2_many(); join
    "walk_w2_reload": fork test_walk_w2_reload(); join
    "walk_w3_list_end": fork test_walk_w3_list_end(); join
    "walk_w4_meta": fork test_walk_w4_meta(); join
    "pi64_formats": fork test_pi64_formats(); join
    "pi64_g1": fork test_pi64_g1(); join
    "pi64_prchk": fork test_pi64_prchk(); join
    "pi64_sts": fork test_pi64_sts(); join
    "pi64_disable": fork test_pi64_disable(); join
    "pi64_mixed": fork test_pi64_mixed(); join
    "perf_read_pi64": fork test_perf_pi64(0); join
    "perf_write_pi64": fork test_perf_pi64(1); join
    "pi64_smoke": fork test_pi64_smoke(); join
    "pi64_check_errors": fork test_pi64_check_errors(); join
    "pi64_straddle": fork test_pi64_straddle(); join
    "pi64_fmt_limits": fork test_pi64_fmt_limits(); join
    "pi64_lbstm_regs": fork test_pi64_lbstm_regs(); join
    "pi64_wz": fork test_pi64_wz(); join
    "pi64_ref_location": fork test_pi64_ref_location(); join
    "pi64_write_fault": fork test_pi64_write_fault(); join
    "pi64_modes": fork test_pi64_modes(); join
    "dsm_ad_clear": fork test_dsm_ad_clear(); join
    "dsm_ranges": fork test_dsm_ranges(); join
    "dsm_prp_cross": fork test_dsm_prp_cross(); join
    "dsm_sgl": fork test_dsm_sgl(); join
    "dsm_field_checks": fork test_dsm_field_checks(); join
    "dsm_range_errors": fork test_dsm_range_errors(); join
    "dsm_nsze": fork test_dsm_nsze(); join
    "dsm_slverr": fork test_dsm_slverr(); join
    "dsm_rewrite": fork test_dsm_rewrite(); join
    "dsm_pi_read": fork test_dsm_pi_read(); join
    "dsm_mix": fork test_dsm_mix(); join
    "dsm_abort_shutdown": fork test_dsm_abort_shutdown(); join
    "dsm_delete_sq": fork test_dsm_delete_sq(); join
    "dsm_cc_reset": fork test_dsm_cc_reset(); join
    "dsm_random": fork test_dsm_random(); join
    "zone_basic": fork test_zone_basic(); join
    "zone_pi": fork test_zone_pi(); join
    "zone_remap": fork test_zone_remap(); join
    "zone_checks": fork test_zone_checks(); join
    "zone_status": fork test_zone_status(); join
    "zone_errors": fork test_zone_errors(); join
    "zone_alloc_timing": fork test_zone_alloc_timing(); join
    "zone_frame_order": fork test_zone_frame_order(); join
    "zone_smoke": fork test_zone_smoke(); join
    "zone_abort_failed": fork test_zone_abort_failed(); join
    "zone_reset_alloc": fork test_zone_reset_alloc(); join
    "zone_abort_sys": fork test_zone_abort_sys(); join
    "zone_many": fork test_zone_many(); join
    "zone_random": fork test_zone_random(); join
    "perf_append": fork test_perf_append(); join
    "xfer_fail_order": fork test_xfer_fail_order(); join
    "sgl_cancel_done": fork test_sgl_cancel_done(); join
    "list_err_grant": fork test_list_err_grant(); join
    "sgl_fail_later": fork test_sgl_fail_later(); join
    "reset_held_port": fork test_reset_held_port(); join
    "rst_stale_resp": fork test_rst_stale_resp(); join
    "mbox_xfer_reset_end": fork test_mbox_xfer_reset_end(); join
    default: tb_fail($sformatf("no test named %s", test_name));
  endcase
  // verilog_format: on
  final_checks();
  report_and_finish();
end
