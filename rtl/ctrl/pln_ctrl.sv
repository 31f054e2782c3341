// Controller enable, reset drain, shutdown and fatal status sequencing.
module pln_ctrl (
    input  logic            clk,
    input  logic            rst_n,
    output logic            m_axi_flush_req,
    input  logic            m_axi_flush_ack,
    output logic            m_msix_flush_req,
    input  logic            m_msix_flush_ack,
           pln_bar_if.ctrl  bar_if,
           pln_ctrl_if.ctrl ctrl_if,
           pln_be_if.ctrl   be_if
);

  typedef enum logic [3:0] {
    ST_PEER_DROP,  // peers drop traffic from before rst_n
    ST_PEER_WAIT,  // peers release their acknowledgements
    ST_INIT,       // init_req pulse
    ST_INIT_GAP,   // units drop init_done
    ST_INIT_WAIT,  // wait for every init_done
    ST_OFF,        // disabled, waiting for CC.EN
    ST_FAILED,     // bad enable settings, waiting for CC.EN to clear
    ST_RUN,
    ST_DRAIN       // controller reset: wait for idle, the backend abort and firmware
  } state_e;

  typedef enum logic [1:0] {
    SD_NONE,
    SD_IDLE_WAIT,
    SD_FLUSH_WAIT,
    SD_DONE
  } shut_e;

  state_e       state;
  logic   [2:0] peer_acked;  // bridge, MSI-X path, backend
  shut_e        shut;
  logic         resetting;  // the init in progress ends a controller reset
  logic         boot;
  logic         rdy;
  logic         cfs;
  logic   [1:0] shst;
  logic         shut_seen;  // a shutdown was requested since the last enable
  logic         init_req;
  logic         adm_load;
  logic         all_init_done;
  logic         all_idle;
  logic         settings_ok;
  logic         cc_en;
  logic   [2:0] cc_css;
  logic   [3:0] cc_mps;
  logic   [2:0] cc_ams;
  logic   [1:0] cc_shn;

  assign cc_en = bar_if.cc.en;
  assign cc_css = bar_if.cc.css;
  assign cc_mps = bar_if.cc.mps;
  assign cc_ams = bar_if.cc.ams;
  assign cc_shn = bar_if.cc.shn;

  assign boot = (state == ST_PEER_DROP) || (state == ST_PEER_WAIT) ||
      (!resetting && state inside {ST_INIT, ST_INIT_GAP, ST_INIT_WAIT});

  assign all_init_done = ctrl_if.queue_init_done && ctrl_if.ctx_init_done &&
      ctrl_if.xfer_init_done && ctrl_if.stage_init_done && ctrl_if.cpl_init_done &&
      ctrl_if.intr_init_done;

  assign all_idle = ctrl_if.fetch_idle && ctrl_if.xfer_idle && ctrl_if.dma_idle &&
      ctrl_if.pi_idle && ctrl_if.cpl_idle && ctrl_if.intr_idle && ctrl_if.be_idle;

  assign settings_ok = (cc_css == 3'd0) && (cc_mps == 4'd0) && (cc_ams[2:1] == 2'b00);

  // MAIN SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= ST_PEER_DROP;
      resetting <= 1'b0;
      init_req  <= 1'b0;
      adm_load  <= 1'b0;
      rdy       <= 1'b0;
      cfs       <= 1'b0;
    end else begin
      init_req <= 1'b0;
      adm_load <= 1'b0;

      case (state)
        ST_PEER_DROP: begin
          if (peer_acked == 3'b111) state <= ST_PEER_WAIT;
        end
        ST_PEER_WAIT: begin
          if (!m_axi_flush_ack && !m_msix_flush_ack && !be_if.abort_ack) state <= ST_INIT;
        end
        ST_INIT: begin
          init_req <= 1'b1;
          state    <= ST_INIT_GAP;
        end
        ST_INIT_GAP: state <= ST_INIT_WAIT;
        ST_INIT_WAIT: begin
          if (all_init_done) begin
            state     <= ST_OFF;
            resetting <= 1'b0;
            if (resetting) begin
              rdy <= 1'b0;
              cfs <= 1'b0;
            end
          end
        end
        ST_OFF: begin
          if (cc_en) begin
            if (settings_ok) begin
              adm_load <= 1'b1;
              rdy      <= 1'b1;
              state    <= ST_RUN;
            end else begin
              cfs   <= 1'b1;
              state <= ST_FAILED;
            end
          end
        end
        ST_FAILED: begin
          if (!cc_en) begin
            resetting <= 1'b1;
            state     <= ST_DRAIN;
          end
        end
        ST_RUN: begin
          if (!cc_en) begin
            resetting <= 1'b1;
            state     <= ST_DRAIN;
          end else if (ctrl_if.cfs_fetch || ctrl_if.cfs_cqe) begin
            cfs <= 1'b1;
          end
        end
        ST_DRAIN: begin
          if (all_idle && be_if.abort_ack && ctrl_if.fw_reset_ack) state <= ST_INIT;
        end
        default:     state <= ST_INIT;
      endcase
    end
  end

  // PEER FLUSH AFTER RESET
  // Each acknowledgement is kept once seen, and every request is dropped
  // together when the last one arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_acked <= '0;
    end else if (state == ST_PEER_DROP) begin
      peer_acked <= peer_acked | {m_axi_flush_ack, m_msix_flush_ack, be_if.abort_ack};
    end else begin
      peer_acked <= '0;
    end
  end

  // Requests rise in the first cycle after reset, so they are gated by rst_n.
  assign m_axi_flush_req  = rst_n && (state == ST_PEER_DROP) && !peer_acked[2];
  assign m_msix_flush_req = rst_n && (state == ST_PEER_DROP) && !peer_acked[1];

  // SHUTDOWN
  // SHST returns to 00b when SHN is cleared, but fetching stays off until the
  // next controller reset. A flush already sent is still waited for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shut      <= SD_NONE;
      shst      <= 2'b00;
      shut_seen <= 1'b0;
    end else if (state != ST_RUN) begin
      if (state == ST_INIT_WAIT && all_init_done && resetting) begin
        shut      <= SD_NONE;
        shst      <= 2'b00;
        shut_seen <= 1'b0;
      end else if (shut == SD_FLUSH_WAIT && be_if.flush_done) begin
        shut <= SD_NONE;
      end
    end else begin
      case (shut)
        SD_NONE: begin
          if (cc_shn != 2'b00) begin
            shut      <= SD_IDLE_WAIT;
            shst      <= 2'b01;
            shut_seen <= 1'b1;
          end
        end
        SD_IDLE_WAIT: begin
          if (cc_shn == 2'b00) begin
            shut <= SD_NONE;
            shst <= 2'b00;
          end else if (ctrl_if.io_idle) begin
            shut <= SD_FLUSH_WAIT;
          end
        end
        SD_FLUSH_WAIT: begin
          if (be_if.flush_done) begin
            shut <= (cc_shn == 2'b00) ? SD_NONE : SD_DONE;
            shst <= (cc_shn == 2'b00) ? 2'b00 : 2'b10;
          end else if (cc_shn == 2'b00) begin
            shst <= 2'b00;
          end
        end
        SD_DONE: begin
          if (cc_shn == 2'b00) begin
            shut <= SD_NONE;
            shst <= 2'b00;
          end
        end
        default: shut <= SD_NONE;
      endcase
    end
  end

  // FLUSH REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_if.flush_req <= 1'b0;
    end else begin
      be_if.flush_req <= (state == ST_RUN) && (shut == SD_IDLE_WAIT) && (cc_shn != 2'b00) &&
          ctrl_if.io_idle;
    end
  end

  // ADMIN QUEUE AND PAGE SETTINGS
  // Sampled when the controller is enabled, so later CC and AQA writes have no effect.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_if.asqs <= '0;
      ctrl_if.acqs <= '0;
      ctrl_if.asq  <= '0;
      ctrl_if.acq  <= '0;
      ctrl_if.ams  <= '0;
    end else if (state == ST_OFF && cc_en && settings_ok) begin
      ctrl_if.asqs <= bar_if.aqa_asqs;
      ctrl_if.acqs <= bar_if.aqa_acqs;
      ctrl_if.asq  <= bar_if.asq;
      ctrl_if.acq  <= bar_if.acq;
      ctrl_if.ams  <= cc_ams;
    end
  end

  // BROADCAST
  assign ctrl_if.init_req = init_req;
  assign ctrl_if.adm_load = adm_load;
  assign ctrl_if.run = (state == ST_RUN);
  assign ctrl_if.fetch_en = (state == ST_RUN) && !cfs && !shut_seen;
  assign ctrl_if.shutdown = shut_seen;
  // A fatal status also halts the units, which stops CQE writes and messages
  // until the host resets the controller.
  assign ctrl_if.halt = resetting || boot || cfs;
  assign be_if.abort_req = resetting || (rst_n && (state == ST_PEER_DROP) && !peer_acked[0]);

  assign bar_if.csts = '{shst_complete: shst[1], shst_busy: shst[0], cfs: cfs, rdy: rdy};

endmodule
