// -----------------------------------------------------------------------------
// kvr_egress.sv : hard decisions, output packing and status beat
// -----------------------------------------------------------------------------

module kvr_egress
  import kvr_pkg::*;
#(
    parameter kvr_cfg_t Cfg       = KvrDefaultCfg,
    parameter type      rd_edge_t = logic,
    parameter type      app_col_t = logic,
    parameter type      llr_col_t = logic,
    parameter type      slot_rd_t = logic,
    parameter type      fin_job_t = logic,
    parameter type      retire_t  = logic
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         fin_valid_i,
    input  fin_job_t                     fin_job_i,
    output logic                         fin_ready_o,
    // Only valid, fin, col and last of a read matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_edge_t                     rd_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  app_col_t                     rot_data_i,
    output slot_rd_t                     chan_rd_o,
    input  llr_col_t                     chan_data_i,
    output logic     [  StreamWidth-1:0] m_axis_tdata_o,
    output logic     [StreamWidth/8-1:0] m_axis_tkeep_o,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic                         m_axis_tlast_o,
    output retire_t                      retire_o,
    output logic                         busy_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned Lanes       = Cfg.ZMax;
  localparam int unsigned AppWidth    = Cfg.AppWidth;
  localparam int unsigned LlrWidth    = Cfg.LlrWidth;
  localparam int unsigned Groups      = Lanes / 8;
  localparam int unsigned Quads       = (Groups + 3) / 4;
  localparam int unsigned ColWidth    = col_w(Cfg);
  localparam int unsigned ZBytesWidth = ZFieldWidth - 3;
  localparam int unsigned BeatBytes   = StreamWidth / 8;
  localparam int unsigned ChunkBytes  = (Groups < BeatBytes) ? Groups : BeatBytes;
  localparam int unsigned Chunks      = (Groups + ChunkBytes - 1) / ChunkBytes;
  localparam int unsigned ChunkBits   = 8 * ChunkBytes;
  localparam int unsigned ChunkWidth  = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned GearWidth   = StreamWidth + ChunkBits;
  localparam int unsigned FillWidth   = $clog2(GearWidth / 8 + 1);

  typedef enum logic [2:0] {
    StIdle,
    StCollect,
    StSend,
    StStatus,
    StAck
  } state_e;

  // ===========================================================================
  // Frame capture
  // ===========================================================================

  state_e                state_q;
  fin_job_t              job_q;
  logic                  fin_ready_q;
  logic     [Groups-1:0] group_mask_q;
  logic                  fin_fire;

  assign fin_fire = fin_valid_i && fin_ready_q;

  logic job_clk;

  kvr_icg u_job_icg (
      .clk_i    (clk_i),
      .en_i     (fin_fire),
      .test_en_i(1'b0),
      .clk_o    (job_clk)
  );

  // Z / 8 bytes per column, read in chunks of at most one beat
  logic [ZBytesWidth-1:0] z_bytes;
  logic [ZBytesWidth-1:0] z_bytes_less;
  logic [ ChunkWidth-1:0] last_chunk_q;
  logic [  FillWidth-1:0] last_bytes_q;

  assign z_bytes      = fin_job_i.prof.z[ZFieldWidth-1:3];
  assign z_bytes_less = z_bytes - 1'b1;

  always_ff @(posedge job_clk) begin
    job_q <= fin_job_i;
    for (int g = 0; g < Groups; g++) begin
      group_mask_q[g] <= ZBytesWidth'(g) < z_bytes;
    end
    last_chunk_q <= ChunkWidth'(z_bytes_less >> 3);
    last_bytes_q <= FillWidth'(z_bytes_less[2:0]) + 1'b1;
  end

  // ===========================================================================
  // Final-pass pipeline
  // ===========================================================================

  // Column and last travel beside the read so the channel word of the slot
  // is requested in R3 and lands together with the rotated APP in R4.
  logic [3:1]               stage_valid_q;
  logic [3:1]               stage_last_q;
  logic [3:1][ColWidth-1:0] stage_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:1], rd_edge_i.valid && rd_edge_i.fin};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_col_q  <= {stage_col_q[2:1], rd_edge_i.col};
    stage_last_q <= {stage_last_q[2:1], rd_edge_i.last};
  end

  always_comb begin
    chan_rd_o       = '0;
    chan_rd_o.valid = stage_valid_q[3];
    chan_rd_o.slot  = job_q.slot;
    chan_rd_o.col   = stage_col_q[3];
  end

  logic                r4_valid_q;
  logic                r4_last_q;
  logic [ColWidth-1:0] r4_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r4_valid_q <= 1'b0;
    end else begin
      r4_valid_q <= stage_valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    r4_last_q <= stage_last_q[3];
    r4_col_q  <= stage_col_q[3];
  end

  // Decisions go to the buffer and differences to the count straight from
  // R4. Lanes at or above Z are counted out per group in the first count
  // stage. Only the frame's valid and last bits travel on to R5, to keep the
  // sequencer's timing.
  logic [Lanes-1:0] decision;
  logic [Lanes-1:0] changed;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      decision[j] = rot_data_i[j][AppWidth-1] && group_mask_q[j/8];
      changed[j]  = rot_data_i[j][AppWidth-1] != chan_data_i[j][LlrWidth-1];
    end
  end

  logic r5_valid_q;
  logic r5_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r5_valid_q <= 1'b0;
    end else begin
      r5_valid_q <= r4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    r5_last_q <= r4_last_q;
  end

  // ===========================================================================
  // Changed-bit count
  // ===========================================================================

  // Ones of eight bits from four full adders and three half adders
  function automatic logic [3:0] count_eight(logic [7:0] bits);
    logic [2:0] sum;
    logic [2:0] carry;
    logic       low;
    logic       low_carry;
    logic       mid;
    logic       mid_carry;
    logic       twos;
    logic       twos_carry;
    sum[0]     = bits[0] ^ bits[1] ^ bits[2];
    carry[0]   = (bits[0] & bits[1]) | (bits[2] & (bits[0] ^ bits[1]));
    sum[1]     = bits[3] ^ bits[4] ^ bits[5];
    carry[1]   = (bits[3] & bits[4]) | (bits[5] & (bits[3] ^ bits[4]));
    sum[2]     = bits[6] ^ bits[7];
    carry[2]   = bits[6] & bits[7];
    low        = sum[0] ^ sum[1] ^ sum[2];
    low_carry  = (sum[0] & sum[1]) | (sum[2] & (sum[0] ^ sum[1]));
    mid        = carry[0] ^ carry[1] ^ carry[2];
    mid_carry  = (carry[0] & carry[1]) | (carry[2] & (carry[0] ^ carry[1]));
    twos       = mid ^ low_carry;
    twos_carry = mid & low_carry;
    return {mid_carry & twos_carry, mid_carry ^ twos_carry, twos, low};
  endfunction

  logic [      Groups-1:0][3:0] group_count_q;
  logic [       Quads-1:0][5:0] quad_count_q;
  logic [ChangedWidth-1:0]      col_count_q;
  logic [ChangedWidth-1:0]      changed_total_q;
  logic [             3:1]      count_valid_q;
  logic [             4:1]      count_last_q;
  logic                         count_done_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      group_count_q[g] <= group_mask_q[g] ? count_eight(changed[8*g+:8]) : 4'd0;
    end
    for (int q = 0; q < Quads; q++) begin
      logic [5:0] sum;
      sum = '0;
      for (int k = 0; k < 4; k++) begin
        if (4 * q + k < Groups) begin
          sum = sum + 6'(group_count_q[4*q+k]);
        end
      end
      quad_count_q[q] <= sum;
    end
    begin
      logic [ChangedWidth-1:0] sum;
      sum = '0;
      for (int q = 0; q < Quads; q++) begin
        sum = sum + ChangedWidth'(quad_count_q[q]);
      end
      col_count_q <= sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      count_last_q  <= '0;
      count_done_q  <= 1'b0;
    end else begin
      count_valid_q <= {count_valid_q[2:1], r4_valid_q};
      count_last_q  <= {count_last_q[3:1], r4_valid_q && r4_last_q};
      if (fin_fire) begin
        count_done_q <= 1'b0;
      end else if (count_last_q[4]) begin
        count_done_q <= 1'b1;
      end
    end
  end

  logic total_clk;

  kvr_icg u_total_icg (
      .clk_i    (clk_i),
      .en_i     (fin_fire || count_valid_q[3]),
      .test_en_i(1'b0),
      .clk_o    (total_clk)
  );

  always_ff @(posedge total_clk) begin
    if (fin_fire) begin
      changed_total_q <= '0;
    end else begin
      changed_total_q <= changed_total_q + col_count_q;
    end
  end

  // ===========================================================================
  // Decision buffer
  // ===========================================================================

  logic                  store;
  logic                  fetch;
  logic [ ColsWidth-1:0] fetch_col_q;
  logic [ChunkWidth-1:0] fetch_chunk_q;
  logic [     Lanes-1:0] fetch_data;

  assign store = r4_valid_q && (ColsWidth'(r4_col_q) < job_q.prof.info_cols);

  kvr_ram_1rw #(
      .Depth(Cfg.MaxCols),
      .Width(Lanes)
  ) u_decisions (
      .clk_i  (clk_i),
      .req_i  (store || fetch),
      .we_i   (store),
      .addr_i (store ? r4_col_q : ColWidth'(fetch_col_q)),
      .wdata_i(decision),
      .rdata_o(fetch_data)
  );

  // ===========================================================================
  // Output gearbox
  // ===========================================================================

  logic [    GearWidth-1:0] gear_q;
  logic [    GearWidth-1:0] gear_d;
  logic [    FillWidth-1:0] fill_q;
  logic [    FillWidth-1:0] fill_d;
  logic                     fetched_q;
  logic [   ChunkWidth-1:0] fetched_chunk_q;
  logic                     fetched_last;
  logic [    ChunkBits-1:0] chunk;
  logic [    ColsWidth-1:0] loaded_q;
  logic                     all_loaded;
  logic                     out_free;
  logic                     emit_data;
  logic                     emit_status;
  logic                     status_fire;
  logic                     last_data;

  logic [  StreamWidth-1:0] out_data_q;
  logic [StreamWidth/8-1:0] out_keep_q;
  logic                     out_last_q;
  logic                     out_valid_q;

  assign out_free   = !out_valid_q || m_axis_tready_i;
  assign all_loaded = loaded_q == job_q.prof.info_cols;
  assign emit_data   = (state_q == StSend) && !fetched_q && out_free
      && ((fill_q >= FillWidth'(BeatBytes)) || (all_loaded && fill_q != '0));
  assign last_data   = all_loaded && (fill_q <= FillWidth'(BeatBytes));
  assign emit_status = (state_q == StStatus) && out_free && count_done_q;
  assign status_fire = out_valid_q && m_axis_tready_i && out_last_q;

  // Lanes at or above Z hold zero, so every chunk ends in zero bytes
  always_comb begin
    logic [Chunks*ChunkBits-1:0] padded;
    padded       = (Chunks * ChunkBits)'(fetch_data);
    chunk        = padded[ChunkBits*fetched_chunk_q+:ChunkBits];
    fetched_last = fetched_chunk_q == last_chunk_q;
  end

  // A chunk is loaded only while less than one beat waits, so the load
  // shift stays below eight bytes. The read is issued one cycle ahead from
  // the next fill level, and the load then takes the RAM output directly.
  always_comb begin
    gear_d = gear_q;
    fill_d = fill_q;
    if (fetched_q) begin
      gear_d = gear_q | (GearWidth'(chunk) << {fill_q[2:0], 3'b000});
      fill_d = fill_q + (fetched_last ? last_bytes_q : FillWidth'(ChunkBytes));
    end else if (emit_data) begin
      gear_d = gear_q >> StreamWidth;
      fill_d = (fill_q >= FillWidth'(BeatBytes)) ? fill_q - FillWidth'(BeatBytes) : '0;
    end
  end

  assign fetch = (state_q == StSend) && (fetch_col_q != job_q.prof.info_cols)
      && (fill_d < FillWidth'(BeatBytes));

  logic gear_clk;

  kvr_icg u_gear_icg (
      .clk_i    (clk_i),
      .en_i     ((state_q == StCollect) || fetched_q || emit_data),
      .test_en_i(1'b0),
      .clk_o    (gear_clk)
  );

  always_ff @(posedge gear_clk) begin
    if (state_q == StCollect) begin
      gear_q <= '0;
    end else begin
      gear_q <= gear_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fetched_chunk_q <= fetch_chunk_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      loaded_q      <= '0;
      fetch_col_q   <= '0;
      fetch_chunk_q <= '0;
    end else if (state_q == StCollect) begin
      fill_q        <= '0;
      loaded_q      <= '0;
      fetch_col_q   <= '0;
      fetch_chunk_q <= '0;
    end else begin
      fill_q <= fill_d;
      if (fetched_q && fetched_last) begin
        loaded_q <= loaded_q + 1'b1;
      end
      if (fetch) begin
        if (fetch_chunk_q == last_chunk_q) begin
          fetch_chunk_q <= '0;
          fetch_col_q   <= fetch_col_q + 1'b1;
        end else begin
          fetch_chunk_q <= fetch_chunk_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic [StreamWidth-1:0] status_beat;

  always_comb begin
    status_beat        = '0;
    status_beat[15:0]  = job_q.job.tag;
    status_beat[21:16] = job_q.result.iters;
    status_beat[24]    = job_q.result.converged;
    status_beat[25]    = job_q.result.len_err;
    status_beat[26]    = job_q.result.prof_err;
    status_beat[47:32] = changed_total_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (emit_data || emit_status) begin
      out_valid_q <= 1'b1;
    end else if (m_axis_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  logic out_clk;

  kvr_icg u_out_icg (
      .clk_i    (clk_i),
      .en_i     (emit_data || emit_status),
      .test_en_i(1'b0),
      .clk_o    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (emit_data) begin
      out_data_q <= gear_q[StreamWidth-1:0];
      for (int b = 0; b < BeatBytes; b++) begin
        out_keep_q[b] <= FillWidth'(b) < fill_q;
      end
    end else begin
      out_data_q <= status_beat;
      out_keep_q <= '1;
    end
  end

  // Reset, so that tlast is known from reset on like the handshake outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_last_q <= 1'b0;
    end else if (emit_data || emit_status) begin
      out_last_q <= !emit_data;
    end
  end

  assign m_axis_tdata_o  = out_data_q;
  assign m_axis_tkeep_o  = out_keep_q;
  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tlast_o  = out_last_q;

  // ===========================================================================
  // Frame sequencer
  // ===========================================================================

  logic    retire_valid_q;
  retire_t retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      fin_ready_q    <= 1'b0;
      fetched_q      <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      fetched_q      <= fetch;
      retire_valid_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          fin_ready_q <= !fin_fire;
          if (fin_fire) begin
            state_q <= StCollect;
          end
        end
        StCollect: begin
          if (r5_valid_q && r5_last_q) begin
            state_q <= StSend;
          end
        end
        StSend: begin
          if (emit_data && last_data) begin
            state_q <= StStatus;
          end
        end
        StStatus: begin
          if (emit_status) begin
            state_q <= StAck;
          end
        end
        StAck: begin
          if (status_fire) begin
            state_q        <= StIdle;
            fin_ready_q    <= 1'b1;
            retire_valid_q <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // The result is kept after the pulse, and the valid bit of this copy stays 0
  logic retire_clk;

  kvr_icg u_retire_icg (
      .clk_i    (clk_i),
      .en_i     ((state_q == StAck) && status_fire),
      .test_en_i(1'b0),
      .clk_o    (retire_clk)
  );

  always_ff @(posedge retire_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
    end else begin
      retire_q.valid          <= 1'b0;
      retire_q.result         <= job_q.result;
      retire_q.result.changed <= changed_total_q;
    end
  end

  always_comb begin
    retire_o       = retire_q;
    retire_o.valid = retire_valid_q;
  end

  assign fin_ready_o = fin_ready_q;
  assign busy_o      = state_q != StIdle;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_axis_hold :
  assert property (out_valid_q && !m_axis_tready_i |=> out_valid_q && $stable(
      out_data_q
  ) && $stable(
      out_keep_q
  ) && $stable(
      out_last_q
  ));
  assert_fin_reads_collect :
  assert property (rd_edge_i.valid && rd_edge_i.fin |-> state_q == StCollect);
  assert_no_store_in_send :
  assert property (store |-> !fetch);
  assert_fill_bound :
  assert property (fill_q <= FillWidth'(GearWidth / 8));
  assert_load_room :
  assert property (fetched_q |-> fill_q < FillWidth'(BeatBytes));
  assert_info_cols :
  assert property (fin_fire |-> fin_job_i.prof.info_cols != '0
      && fin_job_i.prof.info_cols <= fin_job_i.prof.cols);
  assert_ready_idle :
  assert property (fin_ready_q |-> state_q == StIdle);
`endif

endmodule
