// -----------------------------------------------------------------------------
// kvr_ingest.sv : input stream unpacking and channel slots
// -----------------------------------------------------------------------------

module kvr_ingest
  import kvr_pkg::*;
#(
    parameter kvr_cfg_t Cfg       = KvrDefaultCfg,
    parameter type      frame_t   = logic,
    parameter type      slot_rd_t = logic,
    parameter type      llr_col_t = logic
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [StreamWidth-1:0] s_axis_tdata_i,
    input  logic                       s_axis_tvalid_i,
    output logic                       s_axis_tready_o,
    input  logic                       s_axis_tlast_i,
    input  logic                       job_valid_i,
    input  frame_t                     job_i,
    output logic                       job_ready_o,
    output logic                       frame_valid_o,
    output frame_t                     frame_o,
    input  logic                       frame_ready_i,
    input  logic                       slot_free_i,
    input  logic     [  SlotWidth-1:0] slot_free_id_i,
    input  slot_rd_t                   copy_rd_i,
    output llr_col_t                   copy_data_o,
    input  slot_rd_t                   chan_rd_i,
    output llr_col_t                   chan_data_o,
    output logic                       busy_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned LlrWidth   = Cfg.LlrWidth;
  localparam int unsigned Lanes      = Cfg.ZMax;
  localparam int unsigned BeatLanes  = StreamWidth / 8;
  localparam int unsigned Groups     = Lanes / BeatLanes;
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned GroupBits  = BeatLanes * LlrWidth;
  localparam int unsigned ColBits    = Lanes * LlrWidth;
  localparam int unsigned ColWidth   = col_w(Cfg);
  localparam int unsigned NumSlots   = 2;

  localparam logic signed [7:0] LlrMax = 8'sd31;
  localparam logic signed [7:0] LlrMin = -8'sd32;

  typedef enum logic [2:0] {
    StIdle,
    StRecv,
    StZero,
    StPad,
    StDrop
  } state_e;

  typedef enum logic [1:0] {
    SlotFree,
    SlotFill,
    SlotFull,
    SlotTaken
  } slot_state_e;

  // ===========================================================================
  // Control state
  // ===========================================================================

  state_e                       state_q;
  state_e                       state_d;
  slot_state_e                  slot_state_q   [NumSlots];
  frame_t                       slot_frame     [NumSlots];
  logic        [  NumSlots-1:0] len_err_q;
  logic                         fill_slot_q;
  logic                         offer_slot_q;
  logic                         tready_q;
  logic                         job_ready_q;

  logic        [GroupWidth-1:0] group_q;
  logic        [GroupWidth-1:0] group_last_q;
  logic        [  ColWidth-1:0] col_q;
  logic        [  ColWidth-1:0] col_last_q;

  logic                         wr_valid_q;
  logic                         wr_final_q;
  logic        [  ColWidth-1:0] wr_col_q;

  // ===========================================================================
  // Beat unpacking and saturation
  // ===========================================================================

  logic                         job_fire;
  logic                         beat_fire;
  logic                         beat_col_end;
  logic                         beat_frame_end;
  logic        [ GroupBits-1:0] beat_llr;

  assign beat_fire      = s_axis_tvalid_i && tready_q;
  assign beat_col_end   = group_q == group_last_q;
  assign beat_frame_end = beat_col_end && (col_q == col_last_q);

  always_comb begin
    for (int i = 0; i < BeatLanes; i++) begin
      logic signed [7:0] byte_value;
      byte_value = s_axis_tdata_i[8*i+:8];
      if (byte_value > LlrMax) begin
        byte_value = LlrMax;
      end else if (byte_value < LlrMin) begin
        byte_value = LlrMin;
      end
      beat_llr[LlrWidth*i+:LlrWidth] = byte_value[LlrWidth-1:0];
    end
  end

  // ===========================================================================
  // Column register
  // ===========================================================================

  // Each group of eight lanes sits behind its own clock gate, so the column
  // register needs no hold multiplexer. Lanes that the written column must
  // hold as zero are cleared through the shared load data instead of a mask
  // on the write: every group at the start of a frame, the groups after an
  // early last beat, and every group while padding.
  logic [Groups-1:0][GroupBits-1:0] column_q;
  logic [ GroupBits-1:0]            load_llr;
  logic [    Groups-1:0]            group_unread;

  assign load_llr = (state_q == StRecv) ? beat_llr : '0;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_unread[g] = GroupWidth'(g) >= group_q;
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : gen_group
    logic                 group_load;
    logic                 group_clear;
    logic                 group_clk;
    logic [GroupBits-1:0] llr_q;

    assign group_load  = beat_fire && (state_q == StRecv) && (group_q == GroupWidth'(g));
    assign group_clear = job_fire || (state_q == StPad)
        || ((state_q == StZero) && group_unread[g]);

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (group_load || group_clear),
        .test_en_i(1'b0),
        .clk_o    (group_clk)
    );

    always_ff @(posedge group_clk) begin
      llr_q <= load_llr;
    end

    assign column_q[g] = llr_q;
  end

  // ===========================================================================
  // Frame sequencer
  // ===========================================================================

  logic frame_fire;
  logic fill_done;

  assign job_fire   = job_valid_i && job_ready_q;
  assign frame_fire = frame_valid_o && frame_ready_i;
  assign fill_done  = wr_valid_q && wr_final_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (job_fire) begin
          state_d = StRecv;
        end
      end
      StRecv: begin
        if (beat_fire && beat_frame_end) begin
          state_d = s_axis_tlast_i ? StIdle : StDrop;
        end else if (beat_fire && s_axis_tlast_i) begin
          state_d = beat_col_end ? StPad : StZero;
        end
      end
      StZero: begin
        state_d = (col_q == col_last_q) ? StIdle : StPad;
      end
      StPad: begin
        if (col_q == col_last_q) begin
          state_d = StIdle;
        end
      end
      StDrop: begin
        if (s_axis_tvalid_i && s_axis_tlast_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      fill_slot_q  <= 1'b0;
      offer_slot_q <= 1'b0;
      tready_q     <= 1'b0;
      job_ready_q  <= 1'b0;
      wr_valid_q   <= 1'b0;
      wr_final_q   <= 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        slot_state_q[s] <= SlotFree;
      end
    end else begin
      state_q    <= state_d;
      tready_q   <= (state_d == StRecv) || (state_d == StDrop);
      wr_valid_q <= 1'b0;
      wr_final_q <= 1'b0;

      // Column writes
      if (state_q == StRecv && beat_fire && beat_col_end) begin
        wr_valid_q <= 1'b1;
        wr_final_q <= beat_frame_end;
      end
      if (state_q inside {StZero, StPad}) begin
        wr_valid_q <= 1'b1;
        wr_final_q <= col_q == col_last_q;
      end

      // Slot ownership
      if (job_fire) begin
        slot_state_q[fill_slot_q] <= SlotFill;
        fill_slot_q               <= !fill_slot_q;
      end
      if (fill_done) begin
        slot_state_q[!fill_slot_q] <= SlotFull;
      end
      if (frame_fire) begin
        slot_state_q[offer_slot_q] <= SlotTaken;
        offer_slot_q               <= !offer_slot_q;
      end
      if (slot_free_i) begin
        slot_state_q[slot_free_id_i[0]] <= SlotFree;
      end

      job_ready_q <= (state_d == StIdle) && (slot_state_q[fill_slot_q] == SlotFree);
    end
  end

  // ===========================================================================
  // Frame position
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      group_q      <= '0;
      group_last_q <= GroupWidth'(job_i.prof.z[ZFieldWidth-1:3] - 1'b1);
      col_q        <= '0;
      col_last_q   <= ColWidth'(job_i.prof.cols - 1'b1);
    end

    // An early last beat leaves the column to the zero cycle
    if (state_q == StRecv && beat_fire) begin
      group_q <= beat_col_end ? '0 : group_q + 1'b1;
      if (beat_col_end) begin
        col_q <= col_q + 1'b1;
      end
    end

    if (state_q inside {StZero, StPad}) begin
      col_q <= col_q + 1'b1;
    end

    if ((state_q == StRecv && beat_fire) || (state_q inside {StZero, StPad})) begin
      wr_col_q <= col_q;
    end
  end

  // ===========================================================================
  // Frame descriptors
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      len_err_q[fill_slot_q] <= 1'b0;
    end
    if (state_q == StRecv && beat_fire && (s_axis_tlast_i != beat_frame_end)) begin
      len_err_q[!fill_slot_q] <= 1'b1;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_frame
    logic   frame_clk;
    frame_t frame_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (job_fire && (fill_slot_q == s[0])),
        .test_en_i(1'b0),
        .clk_o    (frame_clk)
    );

    // Slot and length error are set apart, so their copies here stay 0
    always_ff @(posedge frame_clk) begin
      frame_q         <= job_i;
      frame_q.slot    <= '0;
      frame_q.len_err <= 1'b0;
    end

    always_comb begin
      slot_frame[s]         = frame_q;
      slot_frame[s].slot    = SlotWidth'(s);
      slot_frame[s].len_err = len_err_q[s];
    end
  end

  // ===========================================================================
  // Channel slots
  // ===========================================================================

  llr_col_t write_data;
  llr_col_t slot_rdata [NumSlots];
  logic     copy_sel_q;
  logic     chan_sel_q;

  assign write_data = column_q;

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    logic                write_hit;
    logic                copy_hit;
    logic                chan_hit;
    logic [ColWidth-1:0] addr;

    assign write_hit = wr_valid_q && (fill_slot_q != s[0]);
    assign copy_hit  = copy_rd_i.valid && (copy_rd_i.slot[0] == s[0]);
    assign chan_hit  = chan_rd_i.valid && (chan_rd_i.slot[0] == s[0]);

    always_comb begin
      if (write_hit) begin
        addr = wr_col_q;
      end else if (copy_hit) begin
        addr = copy_rd_i.col;
      end else begin
        addr = chan_rd_i.col;
      end
    end

    kvr_ram_1rw #(
        .Depth(Cfg.MaxCols),
        .Width(ColBits)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write_hit || copy_hit || chan_hit),
        .we_i   (write_hit),
        .addr_i (addr),
        .wdata_i(write_data),
        .rdata_o(slot_rdata[s])
    );
  end

  always_ff @(posedge clk_i) begin
    copy_sel_q <= copy_rd_i.slot[0];
    chan_sel_q <= chan_rd_i.slot[0];
  end

  assign copy_data_o = slot_rdata[copy_sel_q];
  assign chan_data_o = slot_rdata[chan_sel_q];

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign s_axis_tready_o = tready_q;
  assign job_ready_o     = job_ready_q;
  assign frame_valid_o   = slot_state_q[offer_slot_q] == SlotFull;
  assign frame_o         = slot_frame[offer_slot_q];
  assign busy_o          = state_q != StIdle;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_frame_hold :
  assert property (frame_valid_o && !frame_ready_i |=> frame_valid_o && $stable(frame_o));
  assert_free_taken :
  assert property (slot_free_i |-> slot_free_id_i < SlotWidth'(NumSlots)
      && slot_state_q[slot_free_id_i[0]] == SlotTaken);
  assert_copy_slot :
  assert property (copy_rd_i.valid |-> copy_rd_i.slot < SlotWidth'(NumSlots)
      && slot_state_q[copy_rd_i.slot[0]] inside {SlotFull, SlotTaken});
  assert_chan_slot :
  assert property (chan_rd_i.valid |-> chan_rd_i.slot < SlotWidth'(NumSlots)
      && slot_state_q[chan_rd_i.slot[0]] == SlotTaken);
  assert_reads_apart :
  assert property (copy_rd_i.valid && chan_rd_i.valid |-> copy_rd_i.slot != chan_rd_i.slot);
  assert_write_alone :
  assert property (wr_valid_q |-> slot_state_q[!fill_slot_q] == SlotFill);
  assert_job_when_free :
  assert property (job_fire |-> slot_state_q[fill_slot_q] == SlotFree);
  assert_frame_z :
  assert property (job_fire |-> job_i.prof.z[2:0] == 3'd0 && job_i.prof.z >= ZFieldWidth'(16)
      && job_i.prof.z <= ZFieldWidth'(Cfg.ZMax) && job_i.prof.cols != '0);
`endif

endmodule
