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
`include "test_mbox_smoke.svh"
`include "test_err.svh"
`include "test_mbox.svh"
`include "test_reset_enable.svh"
`include "test_model.svh"
`include "test_err_log.svh"
`include "test_abort_sgl.svh"
`include "test_err_fields.svh"
`include "test_bind.svh"
`include "test_bind_stress.svh"

// TEST SELECTION
initial begin
  host_rng = new(plusarg_int("seed", 1), 1);
  verbose  = $test$plusargs("verbose");
  if (!$value$plusargs("test=%s", test_name)) test_name = "io_basic";
  $display("tb: test %s seed %0d NumIoq %0d NumIoCtx %0d NumVec %0d NumNs %0d", test_name,
           plusarg_int("seed", 1), NumIoq, NumIoCtx, NumVec, NumNs);
  case (test_name)
    "reg_reset": test_reg_reset();
    "mbox_fwd": test_mbox_fwd();
    "mbox_xfer": test_mbox_xfer();
    "reg_access": test_reg_access();
    "enable_disable": test_enable_disable();
    "admin_queues": test_admin_queues();
    "features": test_features();
    "io_basic": test_io_basic(0);
    "io_basic_4k": test_io_basic(1);
    "io_prp": test_io_prp();
    "io_other": test_io_other();
    "io_errors": test_io_errors();
    "io_random": test_io_random();
    "cq_wrap": test_cq_wrap();
    "slverr_data": test_slverr_data();
    "list_err_read", "slverr_list_read": test_list_err(0);
    "list_err_write", "slverr_list_write": test_list_err(1);
    "slverr_fetch": test_slverr_fatal(0);
    "slverr_cqe": test_slverr_fatal(1);
    "media_errors": test_media_errors();
    "msix": test_msix();
    "sq_full_head", "sq_full": test_sq_full_head();
    "cq_unreaped": test_cq_unreaped();
    "perf_latency": test_perf_latency();
    "perf_read": test_perf_stream(0, 0);
    "perf_write": test_perf_stream(1, 0);
    "perf_read_pi": test_perf_stream(0, 1);
    "perf_write_pi": test_perf_stream(1, 1);
    "pi_type1": test_pi(1);
    "pi_type2": test_pi(2);
    "pi_type3": test_pi(3);
    "pi_corner": test_pi_corner();
    "cc_reset_traffic": test_cc_reset_traffic();
    "block_reset": test_block_reset();
    "shutdown": test_shutdown();
    "io_wrr": test_io_wrr();
    "msix_coalesce": test_msix_coalesce();
    "sq_delete_full": test_sq_delete_full();
    "shutdown_delete_sq": test_shutdown_delete_sq();
    "stage_starvation": test_stage_starvation();
    "reset_first_access": test_reset_first_access();
    "queue_16m_cross": test_queue_16m_cross();
    "fetch_rr_group": test_fetch_rr_group();
    "be_flush_fields": test_be_flush_fields();
    "chan_reload": test_chan_reload();
    "sgl_meta_page_end": test_sgl_meta_page_end();
    "ns_format_sweep": test_ns_format_sweep();
    "meet_sq_doorbell": test_meet_sq_doorbell();
    "meet_cq_doorbell": test_meet_cq_doorbell();
    "meet_msix_table": test_meet_msix_table();
    "meet_msix_function": test_meet_msix_function();
    "meet_delete_sq": test_meet_delete_sq();
    "reset_cc_sweep": test_reset_cc_sweep();
    "reset_rst_hold": test_reset_rst_hold();
    "reset_shutdown_idle": test_reset_shutdown_idle();
    "payload_sizes": test_payload_sizes();
    "ns_table": test_ns_table();
    "doorbell_invalid": test_doorbell_invalid();
    "shutdown_cancel": test_shutdown_cancel();
    "sgl_types": test_sgl_types();
    "sgl_chain_pages": test_sgl_chain_pages();
    "sgl_bucket": test_sgl_bucket();
    "sgl_meta": test_sgl_meta();
    "sgl_err_read": test_sgl_errors(0);
    "sgl_err_write": test_sgl_errors(1);
    "sgl_random": test_sgl_random();
    "sgl_err_random": test_sgl_err_random();
    "sgl_tiny": test_sgl_tiny();
    "sgl_data_window": test_sgl_data_window();
    "sgl_cc_reset": test_sgl_cc_reset();
    "sgl_r3": test_sgl_r3();
    "perf_sgl_read": test_perf_sgl(0);
    "perf_sgl_write": test_perf_sgl(1);
    "abort_states": test_abort_states();
    "abort_limit": test_abort_limit();
    "abort_admin": test_abort_admin();
    "abort_meet": test_abort_meet();
    "abort_delete_sq": test_abort_delete_sq();
    "abort_write_cancel": test_abort_write_cancel();
    "aer_limit": test_aer_limit();
    "aer_doorbell": test_aer_doorbell();
    "aer_firmware": test_aer_firmware();
    "aer_admin_cq": test_aer_admin_cq();
    "shutdown_err": test_shutdown_err();
    "error_log": test_error_log();
    "error_log_fields": test_error_log_fields();
    "err_reset": test_err_reset();
    "mbox_identify": test_mbox_identify();
    "mbox_get_log": test_mbox_get_log();
    "mbox_dsm": test_mbox_dsm();
    "mbox_dsm_sgl": test_mbox_dsm_sgl();
    "mbox_xfer_split": test_mbox_xfer_split();
    "mbox_xfer_slverr": test_mbox_xfer_slverr();
    "mbox_out_of_order": test_mbox_out_of_order();
    "mbox_fwd_stall": test_mbox_fwd_stall();
    "mbox_irq": test_mbox_irq();
    "mbox_ack_timeout": test_mbox_ack_timeout();
    "mbox_reset_late": test_mbox_reset_late();
    "mbox_block_reset": test_mbox_block_reset();
    "mbox_shutdown": test_mbox_shutdown();
    "meet_fw_cpl_reset": test_meet_fw_cpl_reset();
    "meet_fw_cpl_delete_sq": test_meet_fw_cpl_delete_sq();
    "meet_fw_xfer_reset": test_meet_fw_xfer_reset();
    "reset_enable_early": test_reset_enable_early();
    "batch_head": test_batch_head();
    "cqe_after_data": test_cqe_after_data();
    "reset_admin_cq_full": test_reset_admin_cq_full();
    "error_log_random": test_error_log_random();
    "abort_sgl": test_abort_sgl();
    "sgl_rst_n": test_sgl_rst_n();
    "abort_write_cancel_pool": test_abort_write_cancel_pool();
    "abort_sgl_meet": test_abort_sgl_meet();
    "perf_short": test_perf_short();
    "chan_list_err": test_chan_list_err();
    "abort_after_mbox": test_abort_after_mbox();
    "bind_stress_reset": test_bind_stress_reset();
    "bind_stress_abort": test_bind_stress_abort();
    "bind_stress_mbox": test_bind_stress_mbox();
    "bind_stress_delete": test_bind_stress_delete();
    "bind_stress_mix": test_bind_stress_mix();
    default: tb_fail($sformatf("no test named %s", test_name));
  endcase
  final_checks();
  report_and_finish();
end
