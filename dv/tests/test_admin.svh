// Raw admin command with an expected status from the model only.
task automatic admin_raw(int unsigned opcode, longint unsigned prp1, int unsigned cdw10,
                         int unsigned cdw11, output int unsigned status);
  sqe_t        sqe;
  int unsigned dw0;
  sqe_init(sqe, opcode, 0);
  sqe_prp(sqe, prp1, 0);
  sqe[10] = cdw10;
  sqe[11] = cdw11;
  admin(sqe, status, dw0);
endtask

task automatic expect_status(int unsigned status, int unsigned expected, string what);
  if (status != expected)
    tb_fail($sformatf("%s: status %s, expected %s", what, status_text(status), status_text(expected)
            ));
endtask

// Create and delete I/O queues, with every error status of the checks.
task automatic test_admin_queues();
  int unsigned     status;
  longint unsigned page;
  localparam int unsigned StInvalidQid = 'h4101;
  localparam int unsigned StInvalidSize = 'h4102;
  localparam int unsigned StInvalidField = 'h4002;
  localparam int unsigned StInvalidVector = 'h4108;
  localparam int unsigned StCqInvalid = 'h4100;
  localparam int unsigned StInvalidDelete = 'h410C;
  bring_up();
  page = alloc_pages(16);
  fill_zero(page, 4096 * 16);

  // Create I/O CQ checks, in order
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (15 << 16) | 0, 1, status);
  expect_status(status, StInvalidQid, "Create CQ 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (15 << 16) | (NumIoq + 1), 1, status);
  expect_status(status, StInvalidQid, "Create CQ above NumIoq");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (0 << 16) | 1, 1, status);
  expect_status(status, StInvalidSize, "Create CQ QSIZE 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (4096 << 16) | 1, 1, status);
  expect_status(status, StInvalidSize, "Create CQ QSIZE 4096");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (15 << 16) | 1, 0, status);
  expect_status(status, StInvalidField, "Create CQ PC 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page + 'h200, (15 << 16) | 1, 1, status);
  expect_status(status, StInvalidField, "Create CQ unaligned base");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (15 << 16) | 1, (NumVec << 16) | 3, status);
  expect_status(status, StInvalidVector, "Create CQ IV NumVec");
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (0 << 16) | 0, (NumVec << 16) | 0, status);
  expect_status(status, StInvalidQid, "Create CQ check order");

  create_pair(1, 16);
  admin_raw(pln_pkg::OPC_ADM_CREATE_CQ, page, (15 << 16) | 1, 1, status);
  expect_status(status, StInvalidQid, "Create CQ that exists");

  // Create I/O SQ checks, in order
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (15 << 16) | 0, (1 << 16) | 1, status);
  expect_status(status, StInvalidQid, "Create SQ 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (15 << 16) | 1, (1 << 16) | 1, status);
  expect_status(status, StInvalidQid, "Create SQ that exists");
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (0 << 16) | 2, (1 << 16) | 1, status);
  expect_status(status, StInvalidSize, "Create SQ QSIZE 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (15 << 16) | 2, (1 << 16) | 0, status);
  expect_status(status, StInvalidField, "Create SQ PC 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (15 << 16) | 2, (0 << 16) | 1, status);
  expect_status(status, StCqInvalid, "Create SQ on CQ 0");
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (15 << 16) | 2, (2 << 16) | 1, status);
  expect_status(status, StCqInvalid, "Create SQ on a CQ that does not exist");
  admin_raw(pln_pkg::OPC_ADM_CREATE_SQ, page, (15 << 16) | 2, ((NumIoq + 1) << 16) | 1, status);
  expect_status(status, StCqInvalid, "Create SQ on a CQ above NumIoq");

  // a second SQ on CQ 1
  create_sq(2, 8, 1, 0, status);
  expect_status(status, StSuccess, "Create SQ 2 on CQ 1");

  // deletes
  delete_queue(0, 1, status);
  expect_status(status, StInvalidDelete, "Delete CQ 1 with SQs attached");
  delete_queue(1, 0, status);
  expect_status(status, StInvalidQid, "Delete SQ 0");
  delete_queue(0, 0, status);
  expect_status(status, StInvalidQid, "Delete CQ 0");
  delete_queue(1, 3, status);
  expect_status(status, StInvalidQid, "Delete SQ that was not created");
  delete_queue(0, NumIoq + 1, status);
  expect_status(status, StInvalidQid, "Delete CQ above NumIoq");
  delete_queue(1, 1, status);
  expect_status(status, StSuccess, "Delete SQ 1");
  delete_queue(0, 1, status);
  expect_status(status, StInvalidDelete, "Delete CQ 1 with SQ 2 attached");
  delete_queue(1, 2, status);
  expect_status(status, StSuccess, "Delete SQ 2");
  delete_queue(0, 1, status);
  expect_status(status, StSuccess, "Delete CQ 1");
  delete_queue(1, 1, status);
  expect_status(status, StInvalidQid, "Delete SQ 1 again");

  // the highest queue identifier, then traffic on a recreated pair
  create_pair(NumIoq, 4);
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  begin
    int unsigned key;
    media_fill(1, 100, 3);
    io_command(NumIoq, pln_pkg::OPC_NVM_READ, 1, 100, 3, key);
    wait_cmd(key);
  end
  create_pair(1, 2);
  begin
    int unsigned key;
    for (int i = 0; i < 5; i++) begin
      media_fill(1, 200 + i, 1);
      io_command(1, pln_pkg::OPC_NVM_READ, 1, 200 + i, 1, key);
    end
    wait_idle();
  end
endtask

// Set and Get Features handled by the hardware.
task automatic test_features();
  int unsigned status;
  int unsigned dw0;
  sqe_t        sqe;
  bring_up();
  get_feature(pln_pkg::FID_NUM_QUEUES, 0, status, dw0);
  set_feature(pln_pkg::FID_NUM_QUEUES, 32'h0003_0003, status, dw0);
  set_feature(pln_pkg::FID_NUM_QUEUES, 32'hFFFF_0001, status, dw0);
  set_feature(pln_pkg::FID_NUM_QUEUES, 32'h0001_FFFF, status, dw0);
  set_feature(pln_pkg::FID_ARBITRATION, 32'h0302_0103, status, dw0);
  get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  if (dw0 != 32'h0302_0103) tb_fail($sformatf("arbitration reads back %h", dw0));
  set_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  set_feature(pln_pkg::FID_INT_COALESCING, 32'h0000_0A05, status, dw0);
  get_feature(pln_pkg::FID_INT_COALESCING, 0, status, dw0);
  set_feature(pln_pkg::FID_INT_COALESCING, 0, status, dw0);
  get_feature(pln_pkg::FID_INT_VEC_CONFIG, 1, status, dw0);
  set_feature(pln_pkg::FID_INT_VEC_CONFIG, (1 << 16) | 1, status, dw0);
  get_feature(pln_pkg::FID_INT_VEC_CONFIG, 1, status, dw0);
  set_feature(pln_pkg::FID_INT_VEC_CONFIG, (1 << 16) | 0, status, dw0);
  set_feature(pln_pkg::FID_INT_VEC_CONFIG, NumVec, status, dw0);
  get_feature(pln_pkg::FID_INT_VEC_CONFIG, NumVec - 1, status, dw0);
  get_feature(pln_pkg::FID_INT_VEC_CONFIG, 0, status, dw0);

  // save bit, select field, other features and forwarded admin commands
  sqe_init(sqe, pln_pkg::OPC_ADM_SET_FEAT, 0);
  sqe[10] = (1 << 31) | pln_pkg::FID_INT_COALESCING;
  admin(sqe, status, dw0);
  sqe_init(sqe, pln_pkg::OPC_ADM_GET_FEAT, 0);
  sqe[10] = (1 << 8) | pln_pkg::FID_ARBITRATION;
  admin(sqe, status, dw0);
  get_feature(8'h02, 0, status, dw0);
  sqe_init(sqe, pln_pkg::OPC_ADM_IDENTIFY, 0);
  sqe[10] = 1;
  sqe_prp(sqe, data_page(), 0);
  admin(sqe, status, dw0);
  sqe_init(sqe, 8'hC0, 0);
  admin(sqe, status, dw0);
endtask
