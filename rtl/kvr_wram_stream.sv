// -----------------------------------------------------------------------------
// kvr_wram_stream.sv : weight word stream with its prefetch FIFO
// -----------------------------------------------------------------------------

module kvr_wram_stream #(
    parameter  kvr_pkg::kvr_cfg_t Cfg        = kvr_pkg::KvrDefaultCfg,
    parameter  type               wt_t       = logic,
    parameter  type               word_t     = logic,
    parameter  int unsigned       Depth      = 4,
    parameter  int unsigned       LastIter   = Cfg.MaxIter - 1,
    localparam int unsigned       WordEdges  = 8,
    localparam int unsigned       LaneWidth  = 3,
    localparam int unsigned       IterWidth  = kvr_pkg::iter_w(Cfg),
    localparam int unsigned       IndexWidth = kvr_pkg::edge_w(Cfg) - LaneWidth,
    localparam int unsigned       AddrWidth  = IterWidth + IndexWidth,
    localparam int unsigned       CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic  [IndexWidth-1:0] first_word_i,
    input  logic  [IndexWidth-1:0] base_word_i,
    input  logic  [IndexWidth-1:0] end_word_i,
    output logic                   fetch_o,
    output logic  [ AddrWidth-1:0] addr_o,
    input  logic                   grant_i,
    input  word_t                  rdata_i,
    input  logic                   pop_i,
    input  logic  [ LaneWidth-1:0] lane_i,
    output logic                   valid_o,
    output wt_t                    head_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  if ((1 << PtrWidth) != Depth || $bits(word_t) != WordEdges * $bits(wt_t)) begin : gen_bad_depth
    $error("kvr_wram_stream needs a power-of-two depth and words of eight weights");
  end

  // ===========================================================================
  // Fetch pointer
  // ===========================================================================

  logic [IndexWidth-1:0] word_q;
  logic [ IterWidth-1:0] iter_q;
  logic                  done_q;
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      iter_q <= '0;
      done_q <= 1'b1;
    end else if (start_i) begin
      word_q <= first_word_i;
      iter_q <= '0;
      done_q <= 1'b0;
    end else if (grant_i) begin
      if (word_q == end_word_i) begin
        word_q <= base_word_i;
        if (iter_q == IterWidth'(LastIter)) begin
          done_q <= 1'b1;
        end else begin
          iter_q <= iter_q + 1'b1;
        end
      end else begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  assign fetch_o = !done_q && count_q < CountWidth'(Depth);
  assign addr_o  = {iter_q, word_q};

  // ===========================================================================
  // Word FIFO
  // ===========================================================================

  // A word is counted from its grant, so the FIFO never overflows. A word
  // still returning at a start lands behind the reset pointers and is
  // overwritten before it can be read.
  logic                 returned_q;
  logic  [PtrWidth-1:0] write_ptr_q;
  logic  [PtrWidth-1:0] read_ptr_q;
  word_t                words       [Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q  <= 1'b0;
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (start_i) begin
      returned_q  <= 1'b0;
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      returned_q <= grant_i;
      count_q    <= count_q + CountWidth'(grant_i) - CountWidth'(pop_i);
      if (returned_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // One clock gate per entry in place of a hold multiplexer per bit
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic  entry_clk;
    word_t entry_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (returned_q && write_ptr_q == PtrWidth'(entry)),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= rdata_i;
    end

    assign words[entry] = entry_q;
  end

  // Head entry and lane in one and-or select, which maps to fewer cells than
  // an entry multiplexer followed by a lane multiplexer
  logic [    Depth-1:0] entry_select;
  logic [WordEdges-1:0] lane_select;

  always_comb begin
    entry_select = '0;
    entry_select[read_ptr_q] = 1'b1;
    lane_select = '0;
    lane_select[lane_i] = 1'b1;
    head_o = '0;
    for (int index = 0; index < Depth; index++) begin
      for (int lane = 0; lane < WordEdges; lane++) begin
        head_o |= words[index][lane] & {$bits(wt_t) {entry_select[index] && lane_select[lane]}};
      end
    end
  end

  assign valid_o = count_q > CountWidth'(returned_q);
  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> fetch_o && !start_i);

  a_pop_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o && !start_i);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));

  a_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PtrWidth'(count_q - CountWidth'(returned_q)) == PtrWidth'(write_ptr_q - read_ptr_q));
`endif

endmodule
