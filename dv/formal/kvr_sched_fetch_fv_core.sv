// -----------------------------------------------------------------------------
// kvr_sched_fetch_fv_core.sv : edge stream rules of the prefetch queue
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"
`include "kvr_sched_fv_cfg.svh"

module kvr_sched_fetch_fv_core #(
    localparam int unsigned CheckCount = 3,
    localparam int unsigned InvCount = 4,
    localparam int unsigned CoverCount = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic       host_valid_i,
    input logic       host_write_i,
    input logic [3:0] host_index_i,
    input logic [1:0] host_col_i,
    input logic [3:0] host_shift_i,
    input logic [1:0] host_worder_i,
    input logic       host_last_i,
    input logic       start_i,
    input logic [8:0] start_base_i,
    input logic [9:0] start_count_i,
    input logic [8:0] base_i,
    input logic [5:0] cap_i,
    input logic [5:0] cols_i,
    input logic [8:0] z_i,
    input logic [3:0] layers_i,
    input logic       flush_i,
    input logic       pop_i,

    output logic                  env_ok_o,
    output logic [CheckCount-1:0] check_o,
    output logic [  InvCount-1:0] inv_o,
    output logic [CoverCount-1:0] cover_o
);

  localparam kvr_pkg::kvr_cfg_t Cfg = `KVR_SCHED_FV_CFG;

  `KVR_TYPEDEF_ALL(Cfg)

  localparam int unsigned Degree = Cfg.MaxDegree;
  localparam int unsigned QueueDepth = 4;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  kvr_edge_host_req_t       host_req;
  logic                     ent_valid;
  logic               [1:0] ent_col;
  logic               [3:0] ent_shift;
  logic               [1:0] ent_worder;
  logic               [1:0] ent_pos;
  logic                     ent_first;
  logic                     ent_last;
  logic                     ent_layer;
  logic               [4:0] ent_iter;
  logic                     ent_iter_last;

  always_comb begin
    host_req              = '0;
    host_req.valid        = host_valid_i;
    host_req.write        = host_write_i;
    host_req.edge_index   = host_index_i;
    host_req.entry.col    = host_col_i;
    host_req.entry.shift  = host_shift_i;
    host_req.entry.worder = host_worder_i;
    host_req.entry.last   = host_last_i;
  end

  kvr_sched_fetch #(
      .Cfg            (Cfg),
      .edge_t         (kvr_edge_t),
      .edge_host_req_t(kvr_edge_host_req_t),
      .edge_host_rsp_t(kvr_edge_host_rsp_t)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .host_req_i     (host_req),
      .host_rsp_o     (),
      .start_i        (start_i),
      .start_base_i   (start_base_i),
      .start_count_i  (start_count_i),
      .base_i         (base_i),
      .cap_i          (cap_i),
      .cols_i         (cols_i),
      .z_i            (z_i),
      .layers_i       (layers_i),
      .flush_i        (flush_i),
      .ent_valid_o    (ent_valid),
      .ent_col_o      (ent_col),
      .ent_shift_o    (ent_shift),
      .ent_worder_o   (ent_worder),
      .ent_pos_o      (ent_pos),
      .ent_first_o    (ent_first),
      .ent_last_o     (ent_last),
      .ent_layer_o    (ent_layer),
      .ent_iter_o     (ent_iter),
      .ent_iter_last_o(ent_iter_last),
      .ent_pop_i      (pop_i),
      .prof_err_o     ()
  );

  // ===========================================================================
  // Environment of kvr_sched
  // ===========================================================================

  typedef struct packed {
    logic [8:0] base;
    logic [5:0] cap;
    logic [5:0] cols;
    logic [8:0] z;
    logic [3:0] layers;
  } held_t;

  held_t held;
  held_t held_q;
  logic  after_start_q;
  logic  held_ok;

  assign held = '{base: base_i, cap: cap_i, cols: cols_i, z: z_i, layers: layers_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_start_q <= 1'b0;
    end else begin
      after_start_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= held;
  end

  // The held frame fields take their new value in the cycle after start and
  // keep it until the cycle after the next start. The iteration cap of a job
  // lies between one and the configured maximum.
  assign held_ok = (after_start_q || held == held_q) && cap_i != '0
      && 32'(cap_i) <= Cfg.MaxIter;

  // kvr_sched pops only a valid entry and never pops, starts or flushes in
  // the same cycle, as kvr_sched_link_fv.sby proves
  assign env_ok_o = held_ok && (!pop_i || ent_valid) && !(pop_i && start_i)
      && !(pop_i && flush_i) && !(start_i && flush_i);

  // ===========================================================================
  // Stream as the scoreboard proof models it
  // ===========================================================================

  // The iteration of the place is one bit wider than the entry field, so
  // that an entry after the final iteration of a cap of MaxIter is caught
  typedef struct packed {
    logic [1:0] pos;
    logic       layer;
    logic [5:0] iter;
  } place_t;

  logic       open_q;
  place_t     place_q;
  logic [5:0] final_iter;
  logic       hold_q;
  logic [1:0] hold_col_q;
  logic [3:0] hold_shift_q;
  logic [1:0] hold_worder_q;
  logic       hold_last_q;
  logic       hold_iter_last_q;

  function automatic place_t next_place(place_t place, logic last, logic iter_last);
    next_place = place;
    next_place.pos = last ? 2'd0 : place.pos + 2'd1;
    if (iter_last) begin
      next_place.iter  = place.iter + 6'd1;
      next_place.layer = 1'b0;
    end else if (last) begin
      next_place.layer = 1'b1;
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      place_q <= '0;
      hold_q  <= 1'b0;
    end else if (start_i) begin
      open_q  <= 1'b1;
      place_q <= '0;
      hold_q  <= 1'b0;
    end else if (flush_i) begin
      open_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      hold_q <= ent_valid && !pop_i;
      if (pop_i) begin
        place_q <= next_place(place_q, ent_last, ent_iter_last);
      end
    end
  end

  assign final_iter = cap_i - 6'd1;

  always_ff @(posedge clk_i) begin
    hold_col_q       <= ent_col;
    hold_shift_q     <= ent_shift;
    hold_worder_q    <= ent_worder;
    hold_last_q      <= ent_last;
    hold_iter_last_q <= ent_iter_last;
  end

  // Entries only while open, annotations that match the stream position, a
  // layer ends at the largest degree, and the head stays until taken
  always_comb begin
    check_o = '1;
    if (ent_valid) begin
      check_o[0] = open_q;
      check_o[1] = ent_pos == place_q.pos && ent_first == (place_q.pos == '0)
          && ent_layer == place_q.layer && 6'(ent_iter) == place_q.iter
          && place_q.iter <= final_iter && (place_q.pos != 2'(Degree - 1) || ent_last)
          && (!ent_iter_last || ent_last);
    end
    if (hold_q) begin
      check_o[2] = ent_valid && ent_col == hold_col_q && ent_shift == hold_shift_q
          && ent_worder == hold_worder_q && ent_last == hold_last_q
          && ent_iter_last == hold_iter_last_q;
    end
  end

  // ===========================================================================
  // Proof invariants
  // ===========================================================================

  // The queue entries and the response in flight follow the stream position
  // one after the other
  place_t expect_place[QueueDepth+1];
  logic   next_layer;

  assign next_layer = u_fetch.layer_count_q != '0;

  always_comb begin
    inv_o = '1;

    inv_o[0] = u_fetch.inflight_q == u_fetch.rsp_valid_q
        && 32'(u_fetch.count_q) + 32'(u_fetch.inflight_q) <= QueueDepth
        && u_fetch.wr_ptr_q == u_fetch.rd_ptr_q + 2'(u_fetch.count_q);

    if (!open_q) begin
      inv_o[1] = u_fetch.count_q == '0 && !u_fetch.rsp_valid_q && !u_fetch.active_q;
    end

    expect_place[0] = place_q;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      expect_place[entry+1] = expect_place[entry];
      if (3'(entry) < u_fetch.count_q) begin
        automatic logic [1:0] index = 2'(u_fetch.rd_ptr_q + 2'(entry));
        inv_o[2] &= u_fetch.queue[index].pos == expect_place[entry].pos
            && u_fetch.queue[index].first == (expect_place[entry].pos == '0)
            && u_fetch.queue[index].layer == expect_place[entry].layer
            && 6'(u_fetch.queue[index].iter) == expect_place[entry].iter
            && expect_place[entry].iter <= final_iter
            && (expect_place[entry].pos != 2'(Degree - 1) || u_fetch.queue[index].last)
            && (!u_fetch.queue[index].iter_last || u_fetch.queue[index].last);
        expect_place[entry+1] = next_place(
            expect_place[entry], u_fetch.queue[index].last, u_fetch.queue[index].iter_last
        );
      end
    end

    // Next entry to push, and the next request
    if (open_q) begin
      inv_o[3] = u_fetch.pos_q == expect_place[u_fetch.count_q].pos
          && next_layer == expect_place[u_fetch.count_q].layer;
      if (u_fetch.rsp_valid_q) begin
        inv_o[3] &= 6'(u_fetch.rsp_iter_q) == expect_place[u_fetch.count_q].iter
            && expect_place[u_fetch.count_q].iter <= final_iter
            && u_fetch.req_iter_q == u_fetch.rsp_iter_q + 5'(u_fetch.rsp_end_q)
            && u_fetch.active_q != (u_fetch.rsp_end_q && 6'(u_fetch.rsp_iter_q) == final_iter);
      end else begin
        inv_o[3] &= !u_fetch.active_q
            || (6'(u_fetch.req_iter_q) == expect_place[u_fetch.count_q].iter);
      end
      if (u_fetch.active_q) begin
        inv_o[3] &= 6'(u_fetch.req_iter_q) <= final_iter;
      end
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // A full queue, a second iteration at the head, a layer of the largest
  // degree taken
  assign cover_o[0] = u_fetch.count_q == 3'(QueueDepth);
  assign cover_o[1] = ent_valid && ent_iter == 5'd1 && ent_first;
  assign cover_o[2] = pop_i && ent_pos == 2'(Degree - 1);

endmodule
