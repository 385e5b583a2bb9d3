// -----------------------------------------------------------------------------
// kvr_frm_switch.sv : mode switch protocol of both directions
// -----------------------------------------------------------------------------

module kvr_frm_switch
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg = KvrFrmDefaultCfg
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Only the enables, start mode, countdown and timeout are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  kvr_frm_ctrl_t         ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kvr_frm_table_t        table_i,
    input  kvr_frm_switch_cmd_t   cmd_i,
    // Only the frame start is read, and the protocol fields of the overhead
    /* verilator lint_off UNUSEDSIGNAL */
    input  kvr_frm_tx_event_t     tx_event_i,
    input  kvr_frm_rx_frame_t     rx_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kvr_frm_tx_fields_t    fields_o,
    output kvr_frm_schedule_t     schedule_o,
    output kvr_frm_switch_state_t state_o,
    output kvr_frm_switch_event_t event_o
);

  // ===========================================================================
  // Shared terms
  // ===========================================================================

  typedef logic [ModeWidth-1:0] mode_t;

  // FC, ROWS and the CRC byte are the deframer's
  /* verilator lint_off UNUSEDSIGNAL */
  kvr_frm_overhead_t                 overhead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              frame_start;
  logic                              frame_read;
  logic              [RowsWidth-1:0] req_entry;
  logic                              req_loaded;

  assign overhead    = rx_frame_i.overhead;
  assign frame_start = tx_event_i.frame_start;
  assign frame_read  = rx_frame_i.decide && rx_frame_i.read;

  // Compared in the cycle of the decision, which the deframer's checking mask
  // covers. The answer and schedule registers below take the result at the
  // same edge, so their protection holds from the next cycle on.
  assign req_entry  = table_i[overhead.req_mode];
  assign req_loaded = (req_entry != '0) && (req_entry == overhead.req_rows);

  // ===========================================================================
  // Transmit request and countdown
  // ===========================================================================

  kvr_frm_switch_e                    state_q;
  mode_t                              tx_mode_q;
  logic                               req_id_q;
  mode_t                              req_mode_q;
  logic            [   RowsWidth-1:0] req_rows_q;
  logic            [     CdWidth-1:0] cd_q;
  logic            [TimeoutWidth-1:0] sent_q;
  logic                               timeout_due;
  logic                               timeout_now;
  logic                               switch_next;
  logic                               answer_match;
  logic                               accept_taken;
  logic                               refuse_taken;
  logic                               tx_failed;
  logic                               tx_switched;
  logic                               answered_q;
  logic                               waiting_q;
  kvr_frm_ack_e                       kept_ack_q;
  logic                               kept_id_q;
  mode_t                              kept_mode_q;
  logic                               stale_q;
  logic                               stale_same;

  // After T request frames the request ends as the next frame starts, and
  // that frame already carries REQ 0. An answer read in its row 0 cycle is
  // too late.
  assign timeout_due = (state_q == SwitchRequest) && (sent_q >= ctrl_i.timeout);
  assign timeout_now = timeout_due && frame_start;
  assign switch_next = (state_q == SwitchCountdown) && (cd_q == '0);

  assign answer_match = frame_read && (overhead.ack_id == req_id_q)
      && (overhead.ack_mode == req_mode_q) && !(stale_q && stale_same);
  assign accept_taken = (state_q == SwitchRequest) && answer_match
      && (overhead.ack == AckAccept) && !timeout_now;
  assign refuse_taken = (state_q == SwitchRequest) && answer_match
      && (overhead.ack == AckRefuse) && !timeout_now;
  assign tx_failed    = ctrl_i.tx_enable && (timeout_now || refuse_taken);
  assign tx_switched  = ctrl_i.tx_enable && frame_start && switch_next;

  // Answer of the last read overhead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_ack_q  <= AckNone;
      kept_id_q   <= 1'b0;
      kept_mode_q <= '0;
    end else if (frame_read) begin
      kept_ack_q  <= overhead.ack;
      kept_id_q   <= overhead.ack_id;
      kept_mode_q <= overhead.ack_mode;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= SwitchIdle;
      tx_mode_q  <= '0;
      req_id_q   <= 1'b0;
      req_mode_q <= '0;
      req_rows_q <= '0;
      cd_q       <= '0;
      sent_q     <= '0;
    end else if (!ctrl_i.tx_enable) begin
      state_q   <= SwitchIdle;
      tx_mode_q <= ctrl_i.start_mode;
      cd_q      <= '0;
      sent_q    <= '0;
    end else begin
      unique case (state_q)
        SwitchIdle: begin
          if (cmd_i.start) begin
            state_q    <= SwitchRequest;
            req_id_q   <= !req_id_q;
            req_mode_q <= cmd_i.mode;
            req_rows_q <= cmd_i.rows;
            sent_q     <= '0;
          end else if (waiting_q && frame_start && (sent_q < ctrl_i.timeout)) begin
            sent_q <= sent_q + 1'b1;
          end
        end
        SwitchRequest: begin
          if (timeout_now) begin
            state_q <= SwitchIdle;
          end else begin
            if (frame_start) begin
              sent_q <= sent_q + 1'b1;
            end
            if (accept_taken) begin
              state_q <= SwitchCountdown;
              cd_q    <= ctrl_i.countdown;
            end else if (refuse_taken) begin
              state_q <= SwitchIdle;
            end
          end
        end
        SwitchCountdown: begin
          if (frame_start) begin
            if (switch_next) begin
              state_q   <= SwitchIdle;
              tx_mode_q <= req_mode_q;
            end else begin
              cd_q <= cd_q - 1'b1;
            end
          end
        end
        default: state_q <= SwitchIdle;
      endcase
    end
  end

  // ===========================================================================
  // Answered state and stale answers
  // ===========================================================================

  // The one-bit REQ_ID repeats every second request, so a new request waits
  // until the last one has an answer. After an enable with the last request
  // unanswered, the wait ends at the first read after T frames, when the
  // frames of the request before it can no longer be on the line.
  logic wait_done;
  logic requested_q;

  assign wait_done = waiting_q && frame_read && (sent_q >= ctrl_i.timeout);

  // Reset starts the same wait. The REQ_ID of the request before the reset is
  // lost, so no answer counts until a request has started since the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q  <= 1'b0;
      waiting_q   <= 1'b1;
      requested_q <= 1'b0;
    end else if (cmd_i.start) begin
      answered_q  <= 1'b0;
      requested_q <= 1'b1;
    end else if (wait_done || (requested_q && frame_read && overhead.ack_id == req_id_q
                 && (overhead.ack == AckAccept || overhead.ack == AckRefuse))) begin
      answered_q <= 1'b1;
      waiting_q  <= 1'b0;
    end else if (!ctrl_i.tx_enable && !answered_q) begin
      waiting_q <= 1'b1;
    end
  end

  // A kept answer that names a new request was given to an older request
  // with the same REQ_ID. The request ignores it until the far end's answer
  // changes. A read in the start cycle is kept first.
  logic         start_stale;
  kvr_frm_ack_e start_ack;
  logic         start_id;
  mode_t        start_mode;

  assign start_ack   = frame_read ? overhead.ack : kept_ack_q;
  assign start_id    = frame_read ? overhead.ack_id : kept_id_q;
  assign start_mode  = frame_read ? overhead.ack_mode : kept_mode_q;
  assign start_stale = (start_ack != AckNone) && (start_id != req_id_q)
      && (start_mode == cmd_i.mode);
  assign stale_same  = (overhead.ack == kept_ack_q) && (overhead.ack_id == kept_id_q)
      && (overhead.ack_mode == kept_mode_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (!ctrl_i.tx_enable) begin
      stale_q <= 1'b0;
    end else if (cmd_i.start) begin
      stale_q <= start_stale;
    end else if (frame_read && !stale_same) begin
      stale_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Receive schedule
  // ===========================================================================

  logic                sched_valid_q;
  mode_t               sched_mode_q;
  logic  [CdWidth-1:0] sched_left_q;
  logic                sched_due;

  assign sched_due = sched_valid_q && (sched_left_q == CdWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_valid_q <= 1'b0;
      sched_mode_q  <= '0;
      sched_left_q  <= '0;
    end else if (!ctrl_i.rx_enable || rx_frame_i.lost) begin
      sched_valid_q <= 1'b0;
      sched_left_q  <= '0;
    end else if (rx_frame_i.decide) begin
      if (frame_read && overhead.cd != '0 && (!sched_valid_q || sched_due) && req_loaded) begin
        sched_valid_q <= 1'b1;
        sched_mode_q  <= overhead.req_mode;
        sched_left_q  <= overhead.cd;
      end else if (sched_due) begin
        sched_valid_q <= 1'b0;
        sched_left_q  <= '0;
      end else if (sched_valid_q) begin
        sched_left_q <= sched_left_q - 1'b1;
      end
    end
  end

  assign schedule_o.valid = sched_valid_q;
  assign schedule_o.next  = sched_due;
  assign schedule_o.mode  = sched_mode_q;

  // ===========================================================================
  // Answer to the far request
  // ===========================================================================

  kvr_frm_ack_e       answer_q;
  logic               ack_id_q;
  mode_t              ack_mode_q;
  logic               accept_valid_q;
  mode_t              accept_mode_q;
  logic         [1:0] idle_reads_q;
  logic               accept_reached;

  // The accepted mode is released by a frame decided in it
  assign accept_reached = rx_frame_i.decide && accept_valid_q && rx_frame_i.mode_valid
      && rx_frame_i.mode == accept_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q       <= AckNone;
      ack_id_q       <= 1'b0;
      ack_mode_q     <= '0;
      accept_valid_q <= 1'b0;
      accept_mode_q  <= '0;
      idle_reads_q   <= '0;
    end else if (!ctrl_i.rx_enable) begin
      answer_q       <= AckNone;
      ack_id_q       <= 1'b0;
      ack_mode_q     <= '0;
      accept_valid_q <= 1'b0;
      accept_mode_q  <= '0;
      idle_reads_q   <= '0;
    end else begin
      if (accept_reached) begin
        accept_valid_q <= 1'b0;
      end
      if (frame_read && overhead.req) begin
        answer_q     <= req_loaded ? AckAccept : AckRefuse;
        ack_id_q     <= overhead.req_id;
        ack_mode_q   <= overhead.req_mode;
        idle_reads_q <= '0;
        accept_valid_q <= req_loaded;
        if (req_loaded) begin
          accept_mode_q <= overhead.req_mode;
        end
      end else if (frame_read && idle_reads_q != 2'd2) begin
        idle_reads_q <= idle_reads_q + 1'b1;
        if (idle_reads_q == 2'd1) begin
          answer_q       <= AckNone;
          accept_valid_q <= 1'b0;
        end
      end
    end
  end

  // Reset and RX_EN clear an accept that the far end may be counting down on,
  // so rule 3 also waits for a read overhead without a request
  logic idle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q <= 1'b0;
    end else if (!ctrl_i.rx_enable) begin
      idle_seen_q <= 1'b0;
    end else if (frame_read && !overhead.req) begin
      idle_seen_q <= 1'b1;
    end
  end

  assign schedule_o.hold = (accept_valid_q || !idle_seen_q) && !sched_valid_q;

  // ===========================================================================
  // Frame fields
  // ===========================================================================

  // The start mode is passed through while disabled, so that the transmitter
  // loads the first row 0 with the mode that the first frame takes
  always_comb begin
    fields_o          = '0;
    fields_o.mode     = tx_mode_q;
    fields_o.req_id   = req_id_q;
    fields_o.ack      = answer_q;
    fields_o.ack_id   = ack_id_q;
    fields_o.ack_mode = ack_mode_q;
    if (!ctrl_i.tx_enable) begin
      fields_o.mode = ctrl_i.start_mode;
    end else if (switch_next) begin
      fields_o.mode = req_mode_q;
    end else if (state_q != SwitchIdle && !timeout_due) begin
      fields_o.req      = 1'b1;
      fields_o.req_mode = req_mode_q;
      fields_o.req_rows = req_rows_q;
      fields_o.cd       = cd_q;
    end
  end

  // ===========================================================================
  // State and protection
  // ===========================================================================

  kvr_frm_mode_mask_t protect;

  always_comb begin
    protect = '0;
    if (ctrl_i.tx_enable) begin
      protect[tx_mode_q] = 1'b1;
    end
    if (state_q != SwitchIdle) begin
      protect[req_mode_q] = 1'b1;
    end
    if (sched_valid_q) begin
      protect[sched_mode_q] = 1'b1;
    end
    if (accept_valid_q) begin
      protect[accept_mode_q] = 1'b1;
    end
  end

  // The frame before the switch frame shows CD 1 until the switch frame
  // starts, so that the countdown still reads as running and a switch write
  // is refused.
  assign state_o.tx_mode      = tx_mode_q;
  assign state_o.state        = state_q;
  assign state_o.req_mode     = req_mode_q;
  assign state_o.req_id       = req_id_q;
  assign state_o.cd           = switch_next ? CdWidth'(1) : cd_q;
  assign state_o.answered     = answered_q;
  assign state_o.sched_valid  = sched_valid_q;
  assign state_o.sched_mode   = sched_mode_q;
  assign state_o.accept_valid = accept_valid_q;
  assign state_o.accept_mode  = accept_mode_q;
  assign state_o.answer       = answer_q;
  assign state_o.protect      = protect;

  // ===========================================================================
  // Events
  // ===========================================================================

  kvr_frm_switch_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.tx_switch <= tx_switched;
      event_q.rx_switch <= ctrl_i.rx_enable && rx_frame_i.decide && rx_frame_i.switched;
      event_q.failed    <= tx_failed;
    end
  end

  assign event_o = event_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_start_legal :
  assert property (disable iff (!rst_ni) cmd_i.start |-> ctrl_i.tx_enable
      && state_q == SwitchIdle && cmd_i.mode != tx_mode_q && cmd_i.rows != '0
      && cmd_i.rows <= RowsWidth'(data_rows(Cfg)));

  a_countdown_needs_accept :
  assert property (disable iff (!rst_ni) state_q != SwitchCountdown && !accept_taken
      |=> state_q != SwitchCountdown);

  a_countdown_start :
  assert property (disable iff (!rst_ni) ctrl_i.tx_enable && accept_taken
      |=> state_q == SwitchCountdown && cd_q == $past(ctrl_i.countdown) && cd_q != '0);

  a_countdown_step :
  assert property (disable iff (!rst_ni) ctrl_i.tx_enable && state_q == SwitchCountdown
      && !switch_next |=> state_q == SwitchCountdown
      && cd_q == $past(cd_q) - CdWidth'($past(frame_start)));

  a_stale_names_request :
  assert property (disable iff (!rst_ni) stale_q && state_q == SwitchRequest
      |-> kept_ack_q != AckNone && kept_id_q == req_id_q && kept_mode_q == req_mode_q);

  a_wait_unanswered :
  assert property (disable iff (!rst_ni) waiting_q |-> !answered_q);

  a_reset_wait_only :
  assert property (disable iff (!rst_ni) !requested_q && !answered_q && !wait_done
      |=> !answered_q);

  a_switch_frame :
  assert property (disable iff (!rst_ni) tx_switched |-> !fields_o.req && fields_o.cd == '0
      && fields_o.mode == req_mode_q);

  a_idle_fields :
  assert property (disable iff (!rst_ni) !fields_o.req |-> fields_o.req_mode == '0
      && fields_o.req_rows == '0 && fields_o.cd == '0);

  a_mode_held :
  assert property (disable iff (!rst_ni) ctrl_i.tx_enable && !frame_start
      |=> !ctrl_i.tx_enable || $stable(fields_o.mode));

  a_one_event :
  assert property (disable iff (!rst_ni) !(event_o.tx_switch && event_o.failed));
`endif

endmodule
