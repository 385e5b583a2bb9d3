// -----------------------------------------------------------------------------
// kvr_frm_deskew.sv : lane deskew stores, alignment and reorder
// -----------------------------------------------------------------------------

module kvr_frm_deskew
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg            = KvrFrmDefaultCfg,
    parameter type          lane_word_t    = logic,
    parameter type          lane_lock_t    = logic,
    parameter type          row_t          = logic,
    parameter type          deskew_state_t = logic
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  lane_word_t    [Cfg.NumLanes-1:0] word_i,
    input  lane_lock_t    [Cfg.NumLanes-1:0] lock_i,
    output row_t                             row_o,
    output deskew_state_t                    state_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned NumLanes   = Cfg.NumLanes;
  localparam int unsigned Depth      = Cfg.DeskewDepth;
  localparam int unsigned AddrWidth  = $clog2(Depth);
  localparam int unsigned PtrWidth   = skew_w(Cfg);
  localparam int unsigned StoreWidth = WordWidth + 1;

  // Cycles from the latest lane's word on word_i to its row on row_o
  localparam int unsigned Latency = 3;

  // From 32 words a register-file macro is smaller than flops with their read
  // multiplexer, so the stores ask for one below the wrapper's own threshold
  localparam bit StoreMacro = Depth >= 32;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [NumLanes-1:0] lanes_t;
  typedef logic [NumLanes-1:0][WordWidth-1:0] beat_t;

  localparam ptr_t SkewLimit = ptr_t'(Depth / 2);

  // Write pointer one lap ahead
  function automatic logic store_full(ptr_t wr_ptr, ptr_t rd_ptr);
    return wr_ptr == {~rd_ptr[PtrWidth-1], rd_ptr[PtrWidth-2:0]};
  endfunction

  // ===========================================================================
  // Lane numbers
  // ===========================================================================

  lanes_t                lane_ready;
  lanes_t [NumLanes-1:0] number_onehot;
  lanes_t [NumLanes-1:0] lane_map_q;
  lanes_t                numbers_covered;
  logic                  numbers_kept;
  lanes_t                started_q;
  logic                  engaged;
  logic                  armed;

  always_comb begin
    numbers_covered = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_ready[lane] = lock_i[lane].locked && lock_i[lane].number_valid;
      for (int unsigned number = 0; number < NumLanes; number++) begin
        number_onehot[lane][number] = lock_i[lane].number == LaneIdWidth'(number);
      end
      numbers_covered |= number_onehot[lane];
    end
  end

  assign numbers_kept = number_onehot == lane_map_q;
  assign engaged      = |started_q;

  // Every number below L taken once, and held from the first row 0 written
  assign armed        = enable_i && &lane_ready && (engaged ? numbers_kept : &numbers_covered);

  always_ff @(posedge clk_i) begin
    if (!engaged) begin
      lane_map_q <= number_onehot;
    end
  end

  // ===========================================================================
  // Attempt start
  // ===========================================================================

  // Row of each lane's last word, saturating just above the skew limit. An
  // attempt starts when every lane is past the limit, where a legal skew
  // leaves all lanes in one frame with the next row 0 still ahead.
  ptr_t   [NumLanes-1:0] lane_row_q;
  lanes_t                past_half;
  logic                  attempt_q;
  logic                  attempt;

  // Lane 0's row 0 words since the stores were last emptied, counted to one.
  // A skew above the limit can keep some lane at or below the limit in every
  // cycle, so lane 0's second row 0 starts the attempt instead. A legal skew
  // always takes every lane past the limit before then.
  logic                  zero_row;
  logic                  zero_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_row_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (!enable_i || !lock_i[lane].locked) begin
          lane_row_q[lane] <= '0;
        end else if (word_i[lane].valid) begin
          if (word_i[lane].align) begin
            lane_row_q[lane] <= '0;
          end else if (!past_half[lane]) begin
            lane_row_q[lane] <= lane_row_q[lane] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      past_half[lane] = lane_row_q[lane] > SkewLimit;
    end
  end

  assign zero_row = word_i[0].valid && word_i[0].align;
  assign attempt  = armed && (attempt_q || &past_half || (zero_row && zero_seen_q));

  // ===========================================================================
  // Store pointers
  // ===========================================================================

  // Every store starts with its lane's row 0 at address 0, so one read
  // pointer serves them all. Until alignment the read pointer stays at 0 and
  // a write pointer counts the words of its lane in the attempt.
  ptr_t   [NumLanes-1:0] wr_ptr_q;
  ptr_t   [NumLanes-1:0] wr_ptr_next;
  ptr_t                  rd_ptr_q;
  ptr_t                  rd_ptr_next;
  ptr_t                  rd_ptr_ahead;
  lanes_t                word_valid;
  lanes_t                write;
  lanes_t                full;
  lanes_t                over_limit;
  lanes_t                avail_q;
  lanes_t                avail_next;
  lanes_t                holds_two;
  logic                  aligned_q;
  logic                  read;
  logic                  read_q;
  logic                  last_start;
  logic                  skew_error;
  logic                  overflow;
  logic                  mismatch;
  logic                  align_loss;
  logic                  flush;

  assign rd_ptr_ahead = rd_ptr_q + 1'b1;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      word_valid[lane] = word_i[lane].valid;
      write[lane]      = attempt && word_valid[lane] && (started_q[lane] || word_i[lane].align);
      full[lane]       = store_full(wr_ptr_q[lane], rd_ptr_q);
      over_limit[lane] = wr_ptr_q[lane] > SkewLimit;
      holds_two[lane]  = wr_ptr_q[lane] != rd_ptr_ahead;
    end
  end

  // ===========================================================================
  // Alignment control
  // ===========================================================================

  assign read       = &avail_q;
  assign last_start = !aligned_q && &(started_q | write);

  // The skew error is taken as soon as one lane passes the limit while
  // another has yet to start. Waiting for the last row 0 instead can find the
  // lanes split across two frames again at every retry.
  assign skew_error = armed && !aligned_q && |over_limit;

  // The overflow takes the lane valid rather than the write, which keeps the
  // lane-number compare off the loss path. A lane that disarms flushes anyway.
  assign overflow   = aligned_q && |(full & word_valid);
  assign align_loss = enable_i && aligned_q && (!armed || overflow || mismatch);
  assign flush      = !armed || skew_error || align_loss;

  // A write always leaves a word. Without one, a read empties a store that
  // held a single word.
  always_comb begin
    rd_ptr_next = flush ? '0 : (read ? rd_ptr_ahead : rd_ptr_q);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      wr_ptr_next[lane] = flush ? '0 : wr_ptr_q[lane] + ptr_t'(write[lane]);
      avail_next[lane]  = !flush && (write[lane] || (read ? holds_two[lane] : avail_q[lane]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      attempt_q <= 1'b0;
      aligned_q <= 1'b0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      avail_q   <= '0;
      read_q    <= 1'b0;
    end else begin
      started_q <= flush ? '0 : started_q | write;
      attempt_q <= !flush && attempt;
      aligned_q <= !flush && (aligned_q || last_start);
      wr_ptr_q  <= wr_ptr_next;
      rd_ptr_q  <= rd_ptr_next;
      avail_q   <= avail_next;
      read_q    <= read && !flush;
    end
  end

  // Lane 0 row 0 count, cleared with the stores
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_seen_q <= 1'b0;
    end else begin
      zero_seen_q <= !flush && (zero_seen_q || zero_row);
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  ptr_t [NumLanes-1:0] skew_q;
  logic                skew_error_q;
  logic                align_loss_q;

  // An attempt that ends in a skew error keeps the counts it had reached
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_q       <= '0;
      skew_error_q <= 1'b0;
      align_loss_q <= 1'b0;
    end else begin
      skew_error_q <= skew_error;
      align_loss_q <= align_loss;
      if (!enable_i) begin
        skew_q <= '0;
      end else if (armed && (last_start || skew_error)) begin
        skew_q <= wr_ptr_q;
      end
    end
  end

  always_comb begin
    state_o            = '0;
    state_o.aligned    = aligned_q;
    state_o.skew_error = skew_error_q;
    state_o.align_loss = align_loss_q;
    state_o.skew       = skew_q;
  end

  // ===========================================================================
  // Stores
  // ===========================================================================

  logic   [NumLanes-1:0][StoreWidth-1:0] store_rdata;
  lanes_t                                row_flags;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_store
    kvr_ram_1r1w #(
        .Depth     (Depth),
        .Width     (StoreWidth),
        .ForceMacro(StoreMacro)
    ) u_store (
        .clk_i  (clk_i),
        .re_i   (read),
        .raddr_i(rd_ptr_q[AddrWidth-1:0]),
        .rdata_o(store_rdata[lane]),
        .we_i   (write[lane]),
        .waddr_i(wr_ptr_q[lane][AddrWidth-1:0]),
        .wdata_i({word_i[lane].align, word_i[lane].word})
    );

    assign row_flags[lane] = store_rdata[lane][WordWidth];
  end

  assign mismatch = read_q && |row_flags && !(&row_flags);

  // ===========================================================================
  // Reorder and row output
  // ===========================================================================

  beat_t beat;
  beat_t beat_q;
  logic  row_valid_q;
  logic  row_first_q;

  // One-hot select per logical lane from the registered lane map
  always_comb begin
    beat = '0;
    for (int unsigned number = 0; number < NumLanes; number++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        beat[number] |= store_rdata[lane][WordWidth-1:0] & {WordWidth{lane_map_q[lane][number]}};
      end
    end
  end

  // A row read just before a loss is dropped with the rest of the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= read_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    row_first_q <= &row_flags;
    beat_q      <= beat;
  end

  always_comb begin
    row_o       = '0;
    row_o.valid = row_valid_q;
    row_o.first = row_first_q;
    row_o.data  = beat_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Depth < 8 || (Depth & (Depth - 1)) != 0 || NumLanes < 2 || NumLanes > MaxLanes)
  begin : g_config_error
    $error("kvr_frm_deskew: DeskewDepth must be a power of two from 8, L from 2 to 8");
  end

  // Rising edges since reset, saturating at the longest span of a property.
  // A property that spans n edges up to its last sample also requires n
  // edges since reset there, so that no sample it takes is older than the
  // reset, which a reset of one edge would otherwise allow.
  localparam int unsigned MaxSpan   = Latency;
  localparam int unsigned SpanWidth = $clog2(MaxSpan + 1);

  typedef logic [SpanWidth-1:0] span_t;

  span_t edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != span_t'(MaxSpan)) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_checks
    AvailMatchesPointers :
    assert property (avail_q[lane] == (wr_ptr_q[lane] != rd_ptr_q))
    else $error("kvr_frm_deskew: lane %0d word flag disagrees with the pointers", lane);

    NoReadOfWrittenWord :
    assert property (read && write[lane] && !flush |->
        wr_ptr_q[lane][AddrWidth-1:0] != rd_ptr_q[AddrWidth-1:0])
    else $error("kvr_frm_deskew: lane %0d reads the word it writes", lane);
  end

  ReadOnlyAligned :
  assert property (read |-> aligned_q)
  else $error("kvr_frm_deskew: read while not aligned");

  NoStartWithoutAlignment :
  assert property (&started_q |-> aligned_q)
  else $error("kvr_frm_deskew: every lane started but not aligned");

  NoFullBeforeAlignment :
  assert property (!aligned_q |-> full == '0)
  else $error("kvr_frm_deskew: store full before alignment");

  FullWriteLosesAlignment :
  assert property (aligned_q && enable_i && |(write & full) ##1 edges_q >= span_t'(1) |->
      state_o.align_loss)
  else $error("kvr_frm_deskew: write into a full store without a loss of alignment");

  FlagsEqualOrLoss :
  assert property (read_q && enable_i && |row_flags && !(&row_flags) ##1 edges_q >= span_t'(1)
      |-> state_o.align_loss)
  else $error("kvr_frm_deskew: row with unequal row 0 flags without a loss of alignment");

  SkewErrorInAttempt :
  assert property (skew_error |-> attempt_q)
  else $error("kvr_frm_deskew: skew error outside an attempt");

  SkewWithinLimit :
  assert property ($rose(aligned_q) && edges_q >= span_t'(1) |-> $past(over_limit == '0))
  else $error("kvr_frm_deskew: aligned with a skew above DeskewDepth/2");

  FirstRowAfterAlignment :
  assert property ($rose(aligned_q) && edges_q >= span_t'(1) |-> read)
  else $error("kvr_frm_deskew: no read in the first aligned cycle");

  FirstRowIsRowZero :
  assert property ($rose(aligned_q) ##1 edges_q >= span_t'(2) |-> &row_flags)
  else $error("kvr_frm_deskew: first row after alignment is not row 0");

  LatestRowLatency :
  assert property (last_start && !flush ##1 !flush [* Latency - 1] ##1
      edges_q >= span_t'(Latency) |-> row_o.valid && row_o.first)
  else $error("kvr_frm_deskew: row 0 not out %0d cycles after the last lane's row 0", Latency);

  RowOnlyAligned :
  assert property (row_o.valid |-> state_o.aligned)
  else $error("kvr_frm_deskew: row out while not aligned");

  PulsesExclusive :
  assert property (!(state_o.skew_error && state_o.align_loss))
  else $error("kvr_frm_deskew: skew error and loss of alignment together");

  LossEndsAlignment :
  assert property (state_o.align_loss && edges_q >= span_t'(1) |->
      !state_o.aligned && $past(aligned_q))
  else $error("kvr_frm_deskew: loss pulse without a loss of alignment");

  ControlKnown :
  assert property (!$isunknown(
      {row_o.valid, state_o.aligned, state_o.skew_error, state_o.align_loss, read, write}
  ))
  else $error("kvr_frm_deskew: unknown control output");

`endif

endmodule
