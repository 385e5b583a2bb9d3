// -----------------------------------------------------------------------------
// tb_kvr_csr.sv : unit testbench of the host registers and job queue
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module tb_kvr_csr;

  import kvr_pkg::*;

  localparam kvr_cfg_t Cfg             = KvrDefaultCfg;
  localparam int unsigned ZMax         = Cfg.ZMax;
  localparam int unsigned NumEdges     = 512;
  localparam int unsigned NumIters     = 32;
  localparam int unsigned RandomOps    = 4000;
  localparam int unsigned StreamOps    = 400;
  localparam int unsigned StreamBursts = 4;

  `KVR_TYPEDEF_ALL(Cfg)

  // Readable bits of the edge and weight windows
  localparam logic [31:0] EdgeMask = 32'h011F_003F | ((ZMax - 1) << 8);
  localparam logic [31:0] WtMask   = 32'h0000_0700 | ((1 << Cfg.WeightWidth) - 1);

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic                     clk = 1'b0;
  logic                     rst_n;
  kvr_axil_req_t            axil_req;
  kvr_axil_rsp_t            axil_rsp;
  kvr_edge_host_req_t       edge_req;
  kvr_edge_host_rsp_t       edge_rsp;
  kvr_wt_host_req_t         wt_req;
  kvr_wt_host_rsp_t         wt_rsp;
  logic                     job_valid;
  kvr_frame_t               job;
  logic                     job_ready;
  kvr_retire_t              retire;
  kvr_retire_t              retire_drive;
  logic                     retire_on_exec;
  logic               [2:0] busy;
  logic                     irq;

  // The clock starts low without an edge, so no falling-edge process runs at
  // time zero while the reset is still high
  always #5 clk = ~clk;

  kvr_csr #(
      .Cfg            (Cfg),
      .axil_req_t     (kvr_axil_req_t),
      .axil_rsp_t     (kvr_axil_rsp_t),
      .edge_host_req_t(kvr_edge_host_req_t),
      .edge_host_rsp_t(kvr_edge_host_rsp_t),
      .wt_host_req_t  (kvr_wt_host_req_t),
      .wt_host_rsp_t  (kvr_wt_host_rsp_t),
      .frame_t        (kvr_frame_t),
      .retire_t       (kvr_retire_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .axil_req_i (axil_req),
      .axil_rsp_o (axil_rsp),
      .edge_req_o (edge_req),
      .edge_rsp_i (edge_rsp),
      .wt_req_o   (wt_req),
      .wt_rsp_i   (wt_rsp),
      .job_valid_o(job_valid),
      .job_o      (job),
      .job_ready_i(job_ready),
      .retire_i   (retire),
      .busy_i     (busy),
      .irq_o      (irq)
  );

  // A retire can be lined up with the execute cycle of a register write to
  // test same-cycle priorities.
  always_comb begin
    retire       = retire_drive;
    retire.valid = retire_drive.valid || (retire_on_exec && dut.u_bus.exec_reg_write);
  end

  // ===========================================================================
  // Check tally
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %0t: %s", $time, message);
      end
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int unsigned z;
    int unsigned layers;
    int unsigned cols;
    int unsigned info_cols;
    int unsigned base;
    int unsigned count;
    bit          valid;
  } model_prof_t;

  typedef struct {
    logic [15:0] tag;
    int unsigned profile;
    int unsigned cap;
    bit          et_en;
    bit          taken;
  } model_job_t;

  model_prof_t        model_prof       [       8];
  model_job_t         model_queue      [       $];
  logic        [31:0] model_count      [       6];
  logic        [ 4:0] model_irq_status;
  logic        [ 4:0] model_irq_enable;
  logic        [31:0] model_edge       [NumEdges];
  logic        [31:0] model_wt         [NumIters] [NumEdges];
  int unsigned        model_ram_writes;

  function automatic void model_reset();
    for (int p = 0; p < 8; p++) begin
      model_prof[p] = '{default: 0};
    end
    model_queue.delete();
    for (int i = 0; i < 6; i++) begin
      model_count[i] = '0;
    end
    model_irq_status = '0;
    model_irq_enable = '0;
  endfunction

  function automatic bit model_in_use(int unsigned p);
    foreach (model_queue[i]) begin
      if (model_queue[i].profile == p) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit model_edge_locked(int unsigned e);
    for (int unsigned p = 0; p < 8; p++) begin
      if (model_in_use(
              p
          ) && e >= model_prof[p].base && e < model_prof[p].base + model_prof[p].count) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_prof_ok(int unsigned p);
    model_prof_t f;
    f = model_prof[p];
    return (f.z % 8 == 0) && f.z >= 16 && f.z <= ZMax && f.layers >= 1 && f.layers <= 12
        && f.cols >= 1 && f.cols <= 48 && f.info_cols >= 1 && f.info_cols <= f.cols
        && f.count >= 1 && f.base + f.count <= 512;
  endfunction

  function automatic logic [1:0] model_refuse_write();
    model_count[2]++;
    model_irq_status[2] = 1'b1;
    return RespSlvErr;
  endfunction

  function automatic logic [1:0] model_write(logic [16:0] addr, logic [31:0] data);
    int unsigned p;
    int unsigned field;
    int unsigned e;
    int unsigned t;
    if (addr < 17'h38) begin
      case (addr)
        17'h08: begin
          if (data[0]) begin
            for (int i = 0; i < 6; i++) model_count[i] = '0;
          end
        end
        17'h10: begin
          p = int'(data[18:16]);
          if (model_queue.size() == 8 || !model_prof[p].valid || data[25:20] == 0
              || data[25:20] > 32) begin
            model_count[3]++;
            model_irq_status[1] = 1'b1;
            return RespSlvErr;
          end
          model_queue.push_back('{data[15:0], p, int'(data[25:20]), data[19], 1'b0});
        end
        17'h18:  model_irq_status &= ~data[4:0];
        17'h1C:  model_irq_enable = data[4:0];
        default: ;
      endcase
      return RespOkay;
    end
    if (addr >= 17'h100 && addr < 17'h200) begin
      p = int'(addr[7:5]);
      field = int'(addr[4:2]);
      if (field == 7) return RespSlvErr;
      if (model_in_use(p)) return model_refuse_write();
      case (field)
        0: model_prof[p].z = int'(data[8:0]);
        1: model_prof[p].layers = int'(data[3:0]);
        2: model_prof[p].cols = int'(data[5:0]);
        3: model_prof[p].info_cols = int'(data[5:0]);
        4: model_prof[p].base = int'(data[8:0]);
        5: model_prof[p].count = int'(data[9:0]);
        default: begin
          if (!data[0]) begin
            model_prof[p].valid = 1'b0;
          end else if (model_prof_ok(p)) begin
            model_prof[p].valid = 1'b1;
          end else begin
            return model_refuse_write();
          end
        end
      endcase
      if (field != 6) model_prof[p].valid = 1'b0;
      return RespOkay;
    end
    if (addr >= 17'h1000 && addr < 17'h1800) begin
      e = int'(addr[10:2]);
      if (model_edge_locked(e)) return model_refuse_write();
      model_edge[e] = data & EdgeMask;
      model_ram_writes++;
      return RespOkay;
    end
    if (addr >= 17'h10000) begin
      e = int'(addr[10:2]);
      t = int'(addr[15:11]);
      if (model_edge_locked(e)) return model_refuse_write();
      model_wt[t][e] = data & WtMask;
      model_ram_writes++;
      return RespOkay;
    end
    return RespSlvErr;
  endfunction

  function automatic logic [1:0] model_read(logic [16:0] addr, output logic [31:0] data);
    int unsigned p;
    data = '0;
    if (addr < 17'h38) begin
      case (addr)
        17'h00: data = 32'h4B56_5231;
        17'h04: data = {8'(Cfg.QueueDepth), 4'(Cfg.WeightWidth), 4'(Cfg.AppWidth), 16'(ZMax)};
        17'h0C: data = {28'd0, busy, model_queue.size() != 0};
        17'h14: begin
          data[3:0] = 4'(model_queue.size());
          data[8]   = model_queue.size() == 8;
          data[9]   = model_queue.size() == 0;
        end
        17'h18: data = 32'(model_irq_status);
        17'h1C: data = 32'(model_irq_enable);
        17'h20, 17'h24, 17'h28, 17'h2C, 17'h30, 17'h34: data = model_count[3'((addr-17'h20)>>2)];
        default: data = '0;
      endcase
      return RespOkay;
    end
    if (addr >= 17'h100 && addr < 17'h200) begin
      p = int'(addr[7:5]);
      case (addr[4:2])
        0: data = 32'(model_prof[p].z);
        1: data = 32'(model_prof[p].layers);
        2: data = 32'(model_prof[p].cols);
        3: data = 32'(model_prof[p].info_cols);
        4: data = 32'(model_prof[p].base);
        5: data = 32'(model_prof[p].count);
        6: data = 32'(model_prof[p].valid);
        default: return RespSlvErr;
      endcase
      return RespOkay;
    end
    if (addr >= 17'h1000 && addr < 17'h1800) begin
      data = model_edge[addr[10:2]];
      return RespOkay;
    end
    if (addr >= 17'h10000) begin
      data = model_wt[addr[15:11]][addr[10:2]];
      return RespOkay;
    end
    return RespSlvErr;
  endfunction

  // ===========================================================================
  // Edge table and weight memory stand-ins
  // ===========================================================================

  kvr_edge_t   edge_ram   [NumEdges];
  kvr_wt_t     wt_ram     [NumIters] [NumEdges];
  int unsigned edge_wait;
  int unsigned wt_wait;
  int unsigned ram_writes;

  always @(negedge clk) begin
    if (!rst_n) begin
      edge_rsp  = '0;
      wt_rsp    = '0;
      edge_wait = 0;
      wt_wait   = 0;
    end else begin
      if (edge_rsp.valid) begin
        edge_rsp = '0;
      end else if (edge_req.valid) begin
        if (edge_wait == 0) begin
          edge_rsp.valid = 1'b1;
          if (edge_req.write) begin
            edge_ram[edge_req.edge_index] = edge_req.entry;
            ram_writes++;
          end else begin
            edge_rsp.entry = edge_ram[edge_req.edge_index];
          end
          edge_wait = $urandom_range(3);
        end else begin
          edge_wait--;
        end
      end
      if (wt_rsp.valid) begin
        wt_rsp = '0;
      end else if (wt_req.valid) begin
        if (wt_wait == 0) begin
          wt_rsp.valid = 1'b1;
          if (wt_req.write) begin
            wt_ram[wt_req.iter][wt_req.edge_index] = wt_req.wt;
            ram_writes++;
          end else begin
            wt_rsp.wt = wt_ram[wt_req.iter][wt_req.edge_index];
          end
          wt_wait = $urandom_range(3);
        end else begin
          wt_wait--;
        end
      end
    end
  end

  // ===========================================================================
  // Ingest stand-in: takes jobs and checks their contents
  // ===========================================================================

  int unsigned take_percent;
  int unsigned jobs_taken;

  always @(negedge clk) begin
    if (!rst_n) begin
      job_ready = 1'b0;
    end else begin
      job_ready = ($urandom_range(99) < take_percent);
      if (job_valid && job_ready) begin
        int index;
        index = -1;
        foreach (model_queue[i]) begin
          if (!model_queue[i].taken && index < 0) index = i;
        end
        if (index < 0) begin
          check(1'b0, "job offered with none waiting");
        end else begin
          model_job_t  m;
          model_prof_t f;
          m = model_queue[index];
          f = model_prof[m.profile];
          check(
              job.job.tag == m.tag && job.job.profile == 3'(m.profile)
                && job.job.cap == 6'(m.cap) && job.job.et_en == m.et_en,
              $sformatf("job contents tag %h", job.job.tag));
          check(
              job.prof.z == 9'(f.z) && job.prof.layers == 4'(f.layers)
                && job.prof.cols == 6'(f.cols) && job.prof.info_cols == 6'(f.info_cols)
                && job.prof.edge_base == 9'(f.base) && job.prof.edge_count == 10'(f.count)
                && job.prof.valid,
              "job profile snapshot");
          check(job.slot == '0 && !job.len_err, "job slot and length flag zero");
          model_queue[index].taken = 1'b1;
          jobs_taken++;
        end
      end
    end
  end

  // Sampled after the clock edge, when the design and the model agree
  task automatic queue_now();
    int unsigned waiting;
    @(posedge clk);
    #1;
    waiting = 0;
    foreach (model_queue[i]) begin
      if (!model_queue[i].taken) waiting++;
    end
    check(job_valid == (waiting != 0), $sformatf(
          "job_valid %0b with %0d waiting", job_valid, waiting));
  endtask

  // ===========================================================================
  // Bus monitor (samples at the rising edge, before the design updates)
  // ===========================================================================

  typedef struct {
    bit          write;
    bit          predicted;
    logic [16:0] addr;
    logic [ 1:0] resp;
    logic [31:0] data;
  } bus_txn_t;

  // Accepted requests and transfer counts
  bus_txn_t               bus_accepted[$];
  logic            [16:0] parked_reads[$];
  bit                     bus_predict;
  bit                     aw_open;
  bit                     w_open;
  logic            [16:0] open_addr;
  logic            [31:0] open_data;
  longint unsigned        aw_count;
  longint unsigned        w_count;
  longint unsigned        ar_count;
  longint unsigned        b_count;
  longint unsigned        r_count;

  logic                   last_bvalid;
  logic                   last_bready;
  logic            [ 1:0] last_bresp;
  logic                   last_rvalid;
  logic                   last_rready;
  logic            [ 1:0] last_rresp;
  logic            [31:0] last_rdata;

  // With prediction on, the model is updated here in serving order and the
  // expected response travels with the request.
  function automatic void bus_accept(bit write, logic [16:0] addr, logic [31:0] data);
    bus_txn_t    txn;
    logic [31:0] expected;
    txn.write     = write;
    txn.predicted = bus_predict;
    txn.addr      = addr;
    txn.resp      = RespOkay;
    txn.data      = '0;
    if (bus_predict) begin
      if (write) begin
        txn.resp = model_write(addr, data);
      end else begin
        txn.resp = model_read(addr, expected);
        txn.data = expected;
      end
    end
    bus_accepted.push_back(txn);
  endfunction

  function automatic int unsigned bus_outstanding();
    return bus_accepted.size() + parked_reads.size() + int'(aw_open || w_open);
  endfunction

  // Sampling on the falling edge would race the streaming master, which
  // changes BREADY and RREADY there.
  always @(posedge clk) begin
    bit       aw_fire;
    bit       w_fire;
    bit       ar_fire;
    bit       b_fire;
    bit       r_fire;
    bit       new_b;
    bit       new_r;
    bus_txn_t txn;
    if (!rst_n) begin
      // A transaction in progress at reset is lost
      bus_accepted.delete();
      parked_reads.delete();
      aw_open = 1'b0;
      w_open  = 1'b0;
    end else begin
      aw_fire = axil_req.awvalid && axil_rsp.awready;
      w_fire  = axil_req.wvalid && axil_rsp.wready;
      ar_fire = axil_req.arvalid && axil_rsp.arready;
      b_fire  = axil_rsp.bvalid && axil_req.bready;
      r_fire  = axil_rsp.rvalid && axil_req.rready;

      // Held under backpressure
      if (last_bvalid && !last_bready) begin
        check(axil_rsp.bvalid && axil_rsp.bresp == last_bresp, "B held under backpressure");
      end
      if (last_rvalid && !last_rready) begin
        check(axil_rsp.rvalid && axil_rsp.rresp == last_rresp && axil_rsp.rdata == last_rdata,
              "R held under backpressure");
      end

      // Each response belongs to the oldest request not yet answered
      new_b = axil_rsp.bvalid && !(last_bvalid && !last_bready);
      new_r = axil_rsp.rvalid && !(last_rvalid && !last_rready);
      if (new_b || new_r) begin
        check(!(axil_rsp.bvalid && axil_rsp.rvalid), "B and R valid together");
      end
      if (new_b) begin
        check(bus_accepted.size() != 0 && bus_accepted[0].write,
              "BVALID without an accepted write");
      end
      if (new_r) begin
        check(bus_accepted.size() != 0 && !bus_accepted[0].write,
              "RVALID without an accepted read");
      end

      // Response transfers
      if (b_fire) begin
        b_count++;
        if (bus_accepted.size() != 0 && bus_accepted[0].write) begin
          txn = bus_accepted.pop_front();
          if (txn.predicted) begin
            check(axil_rsp.bresp == txn.resp, $sformatf(
                  "write %h resp %0d expected %0d", txn.addr, axil_rsp.bresp, txn.resp));
          end
        end
      end
      if (r_fire) begin
        r_count++;
        if (bus_accepted.size() != 0 && !bus_accepted[0].write) begin
          txn = bus_accepted.pop_front();
          if (txn.predicted) begin
            check(axil_rsp.rresp == txn.resp && axil_rsp.rdata == txn.data, $sformatf(
                  "read %h data %h resp %0d expected %h resp %0d", txn.addr, axil_rsp.rdata,
                  axil_rsp.rresp, txn.data, txn.resp));
          end
        end
      end

      // Request transfers. A read taken with half a write already in, or in
      // the same cycle, is served after that write.
      if (aw_fire) begin
        aw_count++;
        aw_open   = 1'b1;
        open_addr = axil_req.awaddr;
      end
      if (w_fire) begin
        w_count++;
        w_open    = 1'b1;
        open_data = axil_req.wdata;
      end
      if (ar_fire) begin
        ar_count++;
        if (aw_open || w_open) begin
          parked_reads.push_back(axil_req.araddr);
        end else begin
          bus_accept(1'b0, axil_req.araddr, '0);
        end
      end
      if (aw_open && w_open) begin
        aw_open = 1'b0;
        w_open  = 1'b0;
        bus_accept(1'b1, open_addr, open_data);
        while (parked_reads.size() != 0) bus_accept(1'b0, parked_reads.pop_front(), '0);
      end
    end
    last_bvalid = axil_rsp.bvalid && rst_n;
    last_bready = axil_req.bready;
    last_bresp  = axil_rsp.bresp;
    last_rvalid = axil_rsp.rvalid && rst_n;
    last_rready = axil_req.rready;
    last_rresp  = axil_rsp.rresp;
    last_rdata  = axil_rsp.rdata;
  end

  // ===========================================================================
  // AXI4-Lite master tasks (drive on the falling edge)
  // ===========================================================================

  int unsigned max_delay;

  function automatic int unsigned delay();
    return (max_delay == 0) ? 0 : $urandom_range(max_delay);
  endfunction

  task automatic drive_aw(logic [16:0] addr, int unsigned wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    axil_req.awaddr  = addr;
    axil_req.awvalid = 1'b1;
    while (!axil_rsp.awready) @(negedge clk);
    @(negedge clk);
    axil_req.awvalid = 1'b0;
    axil_req.awaddr  = 17'(addr ^ 17'h1F);
  endtask

  task automatic drive_w(logic [31:0] data, int unsigned wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    axil_req.wdata  = data;
    axil_req.wstrb  = 4'($urandom);
    axil_req.wvalid = 1'b1;
    while (!axil_rsp.wready) @(negedge clk);
    @(negedge clk);
    axil_req.wvalid = 1'b0;
    axil_req.wdata  = ~data;
  endtask

  task automatic drive_ar(logic [16:0] addr, int unsigned wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    axil_req.araddr  = addr;
    axil_req.arvalid = 1'b1;
    while (!axil_rsp.arready) @(negedge clk);
    @(negedge clk);
    axil_req.arvalid = 1'b0;
    axil_req.araddr  = 17'(addr ^ 17'h1F);
  endtask

  task automatic take_b(int unsigned wait_cycles, output logic [1:0] resp);
    repeat (wait_cycles + 1) @(negedge clk);
    axil_req.bready = 1'b1;
    while (!axil_rsp.bvalid) @(negedge clk);
    resp = axil_rsp.bresp;
    @(negedge clk);
    axil_req.bready = 1'b0;
  endtask

  task automatic take_r(int unsigned wait_cycles, output logic [1:0] resp,
                        output logic [31:0] data);
    repeat (wait_cycles + 1) @(negedge clk);
    axil_req.rready = 1'b1;
    while (!axil_rsp.rvalid) @(negedge clk);
    resp = axil_rsp.rresp;
    data = axil_rsp.rdata;
    @(negedge clk);
    axil_req.rready = 1'b0;
  endtask

  // AW and W in a random order, both with random lead times
  task automatic bus_write(logic [16:0] addr, logic [31:0] data, output logic [1:0] resp);
    int unsigned aw_wait;
    int unsigned w_wait;
    aw_wait = delay();
    w_wait  = delay();
    fork
      drive_aw(addr, aw_wait);
      drive_w(data, w_wait);
      take_b(delay(), resp);
    join
  endtask

  task automatic bus_read(logic [16:0] addr, output logic [1:0] resp, output logic [31:0] data);
    fork
      drive_ar(addr, delay());
      take_r(delay(), resp, data);
    join
  endtask

  // Bus access checked against the model
  task automatic write_now(logic [16:0] addr, logic [31:0] data);
    logic [1:0] resp;
    logic [1:0] expected;
    // The model goes first so that a job is known before it can be offered
    expected = model_write(addr, data);
    bus_write(addr, data, resp);
    check(resp == expected, $sformatf(
          "write %h data %h resp %0d expected %0d", addr, data, resp, expected));
  endtask

  task automatic read_now(logic [16:0] addr);
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [ 1:0] expected_resp;
    logic [31:0] expected;
    bus_read(addr, resp, data);
    expected_resp = model_read(addr, expected);
    check(resp == expected_resp && data == expected, $sformatf(
          "read %h data %h resp %0d expected %h resp %0d", addr, data, resp, expected, expected_resp
          ));
  endtask

  task automatic irq_now();
    @(negedge clk);
    @(negedge clk);
    check(irq == |(model_irq_status & model_irq_enable), $sformatf(
          "irq %0b status %b enable %b", irq, model_irq_status, model_irq_enable));
  endtask

  // ===========================================================================
  // Deferred operations
  // ===========================================================================

  // Directed and random steps queue their bus accesses and checks, and one
  // loop runs them. Verilator inlines every call of a task that waits, so
  // this keeps the generated model small.
  typedef enum int {
    OpWrite,
    OpRead,
    OpIrq,
    OpRetire,
    OpWaitTaken,
    OpQueue
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    logic [16:0] addr;
    logic [31:0] data;
  } op_t;

  op_t pending_ops[$];

  function automatic void write_check(logic [16:0] addr, logic [31:0] data);
    pending_ops.push_back('{OpWrite, addr, data});
  endfunction

  function automatic void read_check(logic [16:0] addr);
    pending_ops.push_back('{OpRead, addr, '0});
  endfunction

  function automatic void irq_check();
    pending_ops.push_back('{OpIrq, '0, '0});
  endfunction

  function automatic void retire_head(bit converged, bit len_err, bit prof_err);
    pending_ops.push_back('{OpRetire, '0, {29'd0, converged, len_err, prof_err}});
  endfunction

  function automatic void wait_taken();
    pending_ops.push_back('{OpWaitTaken, '0, '0});
  endfunction

  function automatic void queue_check();
    pending_ops.push_back('{OpQueue, '0, '0});
  endfunction

  task automatic run_ops();
    while (pending_ops.size() != 0) begin
      op_t op;
      op = pending_ops.pop_front();
      case (op.kind)
        OpWrite:     write_now(op.addr, op.data);
        OpRead:      read_now(op.addr);
        OpIrq:       irq_now();
        OpRetire:    retire_now(op.data[2], op.data[1], op.data[0]);
        OpWaitTaken: wait_now();
        default:     queue_now();
      endcase
    end
  endtask

  // ===========================================================================
  // Streaming master
  // ===========================================================================

  // Requests go out in order as soon as their channel is free, without waiting
  // for earlier responses. BREADY follows its own random pattern whatever is
  // outstanding, and RREADY is held low for a random time on every read. The
  // bus monitor predicts the responses.
  task automatic run_stream(int unsigned bready_percent);
    bit              aw_busy;
    bit              w_busy;
    bit              ar_busy;
    int unsigned     aw_lead;
    int unsigned     w_lead;
    int unsigned     ar_lead;
    int unsigned     r_hold;
    int unsigned     stall;
    longint unsigned aw_target;
    longint unsigned w_target;
    longint unsigned ar_target;
    longint unsigned r_seen;
    longint unsigned progress;
    op_t             op;
    aw_busy     = 1'b0;
    w_busy      = 1'b0;
    ar_busy     = 1'b0;
    r_hold      = $urandom_range(7);
    r_seen      = r_count;
    progress    = 0;
    stall       = 0;
    bus_predict = 1'b1;
    while (pending_ops.size() != 0 || aw_busy || w_busy || ar_busy || bus_outstanding() != 0) begin
      @(negedge clk);

      // Requests taken at the last edge
      if (aw_busy && aw_count == aw_target) begin
        aw_busy          = 1'b0;
        axil_req.awvalid = 1'b0;
        axil_req.awaddr  = 17'(axil_req.awaddr ^ 17'h1F);
      end
      if (w_busy && w_count == w_target) begin
        w_busy          = 1'b0;
        axil_req.wvalid = 1'b0;
        axil_req.wdata  = ~axil_req.wdata;
      end
      if (ar_busy && ar_count == ar_target) begin
        ar_busy          = 1'b0;
        axil_req.arvalid = 1'b0;
        axil_req.araddr  = 17'(axil_req.araddr ^ 17'h1F);
      end

      // Next request
      if (pending_ops.size() != 0 && $urandom_range(3) != 0) begin
        if (pending_ops[0].kind == OpWrite && !aw_busy && !w_busy) begin
          op              = pending_ops.pop_front();
          axil_req.awaddr = op.addr;
          axil_req.wdata  = op.data;
          aw_target       = aw_count + 1;
          w_target        = w_count + 1;
          aw_lead         = $urandom_range(2);
          w_lead          = $urandom_range(2);
          aw_busy         = 1'b1;
          w_busy          = 1'b1;
        end else if (pending_ops[0].kind == OpRead && !ar_busy) begin
          op              = pending_ops.pop_front();
          axil_req.araddr = op.addr;
          ar_target       = ar_count + 1;
          ar_lead         = $urandom_range(2);
          ar_busy         = 1'b1;
        end
      end
      if (aw_busy && !axil_req.awvalid) begin
        if (aw_lead == 0) axil_req.awvalid = 1'b1;
        else aw_lead--;
      end
      if (w_busy && !axil_req.wvalid) begin
        if (w_lead == 0) axil_req.wvalid = 1'b1;
        else w_lead--;
      end
      if (ar_busy && !axil_req.arvalid) begin
        if (ar_lead == 0) axil_req.arvalid = 1'b1;
        else ar_lead--;
      end

      // Response readiness
      axil_req.bready = ($urandom_range(99) < bready_percent);
      if (r_count != r_seen) begin
        r_seen          = r_count;
        axil_req.rready = 1'b0;
        r_hold          = $urandom_range(7);
      end else if (axil_rsp.rvalid && !axil_req.rready) begin
        if (r_hold == 0) axil_req.rready = 1'b1;
        else r_hold--;
      end

      // A lost request or response stops the stream as a failure
      if (aw_count + w_count + ar_count + b_count + r_count != progress) begin
        progress = aw_count + w_count + ar_count + b_count + r_count;
        stall    = 0;
      end else if (++stall > 200) begin
        check(1'b0, $sformatf("bus stalled with %0d requests unanswered", bus_outstanding()));
        break;
      end
    end
    axil_req.awvalid = 1'b0;
    axil_req.wvalid  = 1'b0;
    axil_req.arvalid = 1'b0;
    axil_req.bready  = 1'b0;
    axil_req.rready  = 1'b0;
    pending_ops.delete();
    bus_predict = 1'b0;
  endtask

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================

  function automatic logic [16:0] prof_addr(int unsigned p, int unsigned field);
    return 17'(32'h100 + 32 * p + 4 * field);
  endfunction

  function automatic logic [31:0] submit_word(int unsigned p, int unsigned cap, bit et_en,
                                              logic [15:0] tag);
    return {6'd0, 6'(cap), et_en, 3'(p), tag};
  endfunction

  function automatic void load_profile(int unsigned p, int unsigned z, int unsigned layers,
                                       int unsigned cols, int unsigned info_cols, int unsigned base,
                                       int unsigned count);
    write_check(prof_addr(p, 0), 32'(z));
    write_check(prof_addr(p, 1), 32'(layers));
    write_check(prof_addr(p, 2), 32'(cols));
    write_check(prof_addr(p, 3), 32'(info_cols));
    write_check(prof_addr(p, 4), 32'(base));
    write_check(prof_addr(p, 5), 32'(count));
    write_check(prof_addr(p, 6), 32'd1);
  endfunction

  task automatic retire_now(bit converged, bit len_err, bit prof_err);
    @(negedge clk);
    retire_drive                  = '0;
    retire_drive.valid            = 1'b1;
    retire_drive.result.converged = converged;
    retire_drive.result.len_err   = len_err;
    retire_drive.result.prof_err  = prof_err;
    retire_drive.result.iters     = 6'($urandom_range(1, 32));
    retire_drive.result.changed   = 16'($urandom);
    void'(model_queue.pop_front());
    model_count[0]++;
    model_irq_status[0] = 1'b1;
    if (converged) model_count[1]++;
    if (len_err) begin
      model_count[4]++;
      model_irq_status[3] = 1'b1;
    end
    if (prof_err) begin
      model_count[5]++;
      model_irq_status[4] = 1'b1;
    end
    @(negedge clk);
    retire_drive = '0;
  endtask

  task automatic wait_now();
    int unsigned guard;
    guard = 0;
    while (model_queue.size() != 0 && !model_queue[0].taken && guard < 200) begin
      @(negedge clk);
      guard++;
    end
  endtask

  function automatic void read_all_registers();
    for (int unsigned a = 0; a < 32'h40; a += 4) read_check(17'(a));
    queue_check();
  endfunction

  // ===========================================================================
  // Directed scenarios
  // ===========================================================================

  task automatic test_reset_values();
    read_all_registers();
    for (int unsigned p = 0; p < 8; p++) begin
      for (int unsigned f = 0; f < 8; f++) read_check(prof_addr(p, f));
    end
    // Unmapped holes
    read_check(17'h0040);
    read_check(17'h00FC);
    read_check(17'h0200);
    read_check(17'h0FFC);
    read_check(17'h1800);
    read_check(17'hFFFC);
    write_check(17'h0044, 32'hFFFF_FFFF);
    write_check(17'h1800, 32'hFFFF_FFFF);
    write_check(prof_addr(3, 7), 32'h1);
    // Read-only registers ignore writes
    write_check(17'h0000, 32'h1234_5678);
    write_check(17'h0004, 32'h1234_5678);
    write_check(17'h000C, 32'hFFFF_FFFF);
    write_check(17'h0014, 32'hFFFF_FFFF);
    write_check(17'h0020, 32'hFFFF_FFFF);
    write_check(17'h0034, 32'hFFFF_FFFF);
    read_all_registers();
  endtask

  // Access presented from the release of reset is accepted at edge 2
  task automatic test_reset_release();
    logic [ 1:0] resp;
    logic [31:0] data;
    bit          early;
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    axil_req.araddr = 17'h0;
    axil_req.arvalid = 1'b1;
    axil_req.awaddr = 17'h1C;
    axil_req.awvalid = 1'b1;
    axil_req.wdata = 32'h15;
    axil_req.wvalid = 1'b1;
    early = 1'b0;
    repeat (3) begin
      @(negedge clk);
      early |= axil_rsp.arready || axil_rsp.awready || axil_rsp.wready;
    end
    check(!early, "ready low in reset");
    rst_n = 1'b1;
    check(!axil_rsp.arready && !axil_rsp.awready && !axil_rsp.wready, "ready low before edge 1");
    @(negedge clk);
    check(axil_rsp.arready && axil_rsp.awready && axil_rsp.wready, "ready high after edge 1");
    @(negedge clk);
    axil_req.arvalid = 1'b0;
    axil_req.awvalid = 1'b0;
    axil_req.wvalid  = 1'b0;
    check(!axil_rsp.arready && !axil_rsp.awready && !axil_rsp.wready, "taken at edge 2");
    // The write was presented in the same cycle and is served first
    take_b(0, resp);
    check(resp == RespOkay, "first write response");
    void'(model_write(17'h1C, 32'h15));
    take_r(0, resp, data);
    check(resp == RespOkay && data == 32'h4B56_5231, "first read data");
    read_check(17'h1C);
  endtask

  // A read and a write in one cycle: the read sees the written value
  task automatic test_same_cycle(logic [31:0] value);
    logic [ 1:0] wresp;
    logic [ 1:0] rresp;
    logic [31:0] rdata;
    fork
      drive_aw(17'h1C, 0);
      drive_w(value, 0);
      drive_ar(17'h1C, 0);
      take_b(2, wresp);
      take_r(0, rresp, rdata);
    join
    void'(model_write(17'h1C, value));
    check(wresp == RespOkay && rresp == RespOkay && rdata == (value & 32'h1F), $sformatf(
          "write before read, read %h", rdata));
  endtask

  task automatic test_set_valid_checks();
    // Every field out of range alone
    load_profile(1, 64, 4, 24, 20, 0, 40);
    read_check(prof_addr(1, 6));
    write_check(prof_addr(1, 0), 32'd60);
    read_check(prof_addr(1, 6));
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 0), 32'd8);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 0), 32'(ZMax + 8));
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 0), 32'd16);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 0), 32'(ZMax));
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 1), 32'd0);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 1), 32'd13);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 1), 32'd12);
    write_check(prof_addr(1, 2), 32'd0);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 2), 32'd49);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 2), 32'd19);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 3), 32'd19);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 3), 32'd0);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 3), 32'd1);
    write_check(prof_addr(1, 5), 32'd0);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 4), 32'd500);
    write_check(prof_addr(1, 5), 32'd13);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 5), 32'd12);
    write_check(prof_addr(1, 6), 32'd1);
    write_check(prof_addr(1, 6), 32'd0);
    write_check(prof_addr(1, 5), 32'h3FF);
    write_check(prof_addr(1, 4), 32'h1FF);
    write_check(prof_addr(1, 6), 32'd1);
    // A field write clears VALID, so a submission to it is refused
    write_check(prof_addr(1, 6), 32'd0);
    load_profile(1, 32, 2, 8, 4, 0, 16);
    write_check(prof_addr(1, 4), 32'd1);
    read_check(prof_addr(1, 6));
    write_check(17'h10, submit_word(1, 8, 0, 16'h1111));
    read_check(17'h14);
    // Stored widths
    write_check(prof_addr(2, 0), 32'hFFFF_FFFF);
    write_check(prof_addr(2, 1), 32'hFFFF_FFFF);
    write_check(prof_addr(2, 2), 32'hFFFF_FFFF);
    write_check(prof_addr(2, 3), 32'hFFFF_FFFF);
    write_check(prof_addr(2, 4), 32'hFFFF_FFFF);
    write_check(prof_addr(2, 5), 32'hFFFF_FFFF);
    for (int unsigned f = 0; f < 8; f++) read_check(prof_addr(1, f));
    for (int unsigned f = 0; f < 8; f++) read_check(prof_addr(2, f));
    read_check(17'h28);
    read_check(17'h18);
  endtask

  task automatic test_submit_and_lock();
    // Profile 0 valid, profile 4 invalid
    load_profile(0, 32, 2, 8, 6, 100, 20);
    load_profile(5, 16, 1, 4, 2, 110, 30);
    take_percent = 0;
    write_check(17'h10, submit_word(4, 5, 0, 16'hAAAA));
    write_check(17'h10, submit_word(0, 0, 0, 16'hAAAB));
    write_check(17'h10, submit_word(0, 33, 0, 16'hAAAC));
    write_check(17'h10, submit_word(0, 63, 0, 16'hAAAC));
    write_check(17'h10, submit_word(0, 1, 1, 16'h0001));
    write_check(17'h10, submit_word(0, 32, 0, 16'h0002));
    read_check(17'h14);
    read_check(17'h0C);
    // Locked descriptor, valid included
    for (int unsigned f = 0; f < 7; f++) write_check(prof_addr(0, f), 32'd1);
    write_check(prof_addr(0, 6), 32'd0);
    for (int unsigned f = 0; f < 8; f++) read_check(prof_addr(0, f));
    // Edges inside and at the borders of the locked range, and a neighbour
    // profile overlapping it
    write_check(17'(32'h1000 + 4 * 99), 32'hFFFF_FFFF);
    write_check(17'(32'h1000 + 4 * 100), 32'h0112_3405);
    write_check(17'(32'h1000 + 4 * 119), 32'h0112_3405);
    write_check(17'(32'h1000 + 4 * 120), 32'h0103_0201);
    write_check(17'(32'h10000 + 4 * (512 * 0 + 100)), 32'h0000_0523);
    write_check(17'(32'h10000 + 4 * (512 * 31 + 119)), 32'h0000_0523);
    write_check(17'(32'h10000 + 4 * (512 * 31 + 120)), 32'hFFFF_FFFF);
    write_check(17'(32'h10000 + 4 * (512 * 7 + 99)), 32'hFFFF_FFFF);
    read_check(17'(32'h1000 + 4 * 99));
    read_check(17'(32'h1000 + 4 * 100));
    read_check(17'(32'h1000 + 4 * 120));
    read_check(17'(32'h10000 + 4 * (512 * 31 + 120)));
    read_check(17'(32'h10000 + 4 * (512 * 7 + 99)));
    // Other profiles stay writable
    write_check(prof_addr(5, 3), 32'd3);
    write_check(prof_addr(5, 6), 32'd1);
    // Fill the queue
    for (int unsigned i = 0; i < 6; i++) write_check(17'h10, submit_word(5, i + 1, i[0], 16'(i)));
    read_check(17'h14);
    write_check(17'h10, submit_word(5, 3, 0, 16'hFFFF));
    read_check(17'h14);
    read_check(17'h2C);
    read_check(17'h28);
    // Take every job, then retire the two on profile 0
    run_ops();
    take_percent = 60;
    repeat (40) @(negedge clk);
    retire_head(1'b1, 1'b0, 1'b0);
    write_check(17'(32'h1000 + 4 * 100), 32'h0112_3405);
    retire_head(1'b0, 1'b1, 1'b1);
    run_ops();
    repeat (3) @(negedge clk);
    write_check(17'(32'h1000 + 4 * 100), 32'h0112_3405);
    write_check(17'(32'h10000 + 4 * (512 * 31 + 119)), 32'h0000_0523);
    read_check(17'(32'h1000 + 4 * 100));
    read_check(17'(32'h10000 + 4 * (512 * 31 + 119)));
    write_check(prof_addr(0, 6), 32'd0);
    // Profile 5 range overlaps edge 110..139 and is still queued
    write_check(17'(32'h1000 + 4 * 110), 32'h1);
    write_check(17'(32'h1000 + 4 * 139), 32'h1);
    write_check(17'(32'h1000 + 4 * 140), 32'h1);
    read_all_registers();
    write_check(17'h1C, 32'h1F);
    irq_check();
    // Drain the queue
    run_ops();
    while (model_queue.size() != 0) begin
      wait_now();
      retire_now(1'($urandom), 1'($urandom), 1'($urandom));
    end
    read_all_registers();
  endtask

  task automatic test_irq_and_clear();
    logic [1:0] resp;
    write_check(17'h1C, 32'h1F);
    write_check(17'h18, 32'h1F);
    irq_check();
    read_check(17'h18);
    write_check(17'h1C, 32'h04);
    write_check(17'h1000, 32'h0);
    write_check(prof_addr(6, 6), 32'h1);
    irq_check();
    write_check(17'h1C, 32'h1B);
    irq_check();
    write_check(17'h1C, 32'h04);
    irq_check();
    write_check(17'h18, 32'h04);
    irq_check();
    read_all_registers();
    write_check(17'h08, 32'h0);
    read_all_registers();
    write_check(17'h08, 32'h1);
    read_all_registers();
    // Clear against an increment, and W1C against a set, in one cycle
    take_percent = 60;
    load_profile(7, 16, 1, 2, 1, 0, 1);
    write_check(17'h10, submit_word(7, 1, 0, 16'h7777));
    wait_taken();
    write_check(17'h18, 32'h1F);
    run_ops();
    retire_on_exec = 1'b1;
    bus_write(17'h08, 32'h1, resp);
    retire_on_exec = 1'b0;
    void'(model_queue.pop_front());
    void'(model_write(17'h08, 32'h1));
    model_irq_status[0] = 1'b1;
    check(resp == RespOkay, "clear response");
    read_check(17'h20);
    read_check(17'h18);
    write_check(17'h10, submit_word(7, 1, 0, 16'h7778));
    wait_taken();
    run_ops();
    retire_on_exec = 1'b1;
    bus_write(17'h18, 32'h01, resp);
    retire_on_exec = 1'b0;
    void'(model_queue.pop_front());
    model_count[0]++;
    check(resp == RespOkay, "W1C response");
    read_check(17'h18);
    read_check(17'h20);
    irq_check();
  endtask

  // Reset in the middle of a memory access and with jobs queued
  task automatic test_reset_midway();
    logic [1:0] resp;
    load_profile(3, 128 > ZMax ? ZMax : 128, 3, 10, 5, 200, 50);
    write_check(17'h10, submit_word(3, 4, 0, 16'h3333));
    write_check(17'h1C, 32'h1F);
    run_ops();
    fork
      bus_write(17'h1000 + 17'd4, 32'h5, resp);
      begin
        while (!edge_req.valid) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    axil_req = '0;
    model_reset();
    repeat (2) @(negedge clk);
    check(!edge_req.valid && !wt_req.valid && !job_valid && !irq, "outputs cleared in reset");
    rst_n = 1'b1;
    @(negedge clk);
    read_all_registers();
    for (int unsigned f = 0; f < 8; f++) read_check(prof_addr(3, f));
    // Memory content is undefined after a reset, so rewrite what the check reads
    write_check(17'h1000 + 17'd4, 32'h5);
    read_check(17'h1000 + 17'd4);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  function automatic logic [31:0] random_field(int unsigned field);
    case (field)
      0:
      return ($urandom_range(
          9
      ) == 0) ? 32'($urandom_range(
          511
      )) : 32'(8 * $urandom_range(
          2, ZMax / 8
      ));
      1: return 32'($urandom_range(0, 14));
      2: return 32'($urandom_range(0, 50));
      3: return 32'($urandom_range(0, 30));
      4: return 32'($urandom_range(0, 511));
      5: return ($urandom_range(9) == 0) ? 32'($urandom_range(1023)) : 32'($urandom_range(0, 64));
      default: return 32'($urandom_range(1));
    endcase
  endfunction

  function automatic logic [16:0] random_edge_addr();
    int unsigned e;
    int unsigned p;
    p = $urandom_range(7);
    if ($urandom_range(1) == 0 && model_prof[p].count != 0) begin
      e = (model_prof[p].base + $urandom_range(model_prof[p].count)) % 512;
    end else begin
      e = $urandom_range(511);
    end
    if ($urandom_range(1) == 0) return 17'(32'h1000 + 4 * e);
    return 17'(32'h10000 + 4 * (512 * $urandom_range(31) + e));
  endfunction

  task automatic random_traffic(int unsigned operations);
    int unsigned p;
    int unsigned kind;
    logic [16:0] addr;
    for (int unsigned op = 0; op < operations; op++) begin
      run_ops();
      kind = $urandom_range(99);
      p = $urandom_range(7);
      busy = 3'($urandom);
      max_delay = $urandom_range(3);
      if (kind < 20) begin
        int unsigned field;
        field = $urandom_range(5);
        write_check(prof_addr(p, field), random_field(field));
      end else if (kind < 28) begin
        write_check(prof_addr(p, 6), 32'($urandom_range(2) != 0));
      end else if (kind < 32) begin
        load_profile(p, 8 * $urandom_range(2, ZMax / 8), $urandom_range(1, 12), $urandom_range(
                     24, 48), $urandom_range(1, 24), $urandom_range(0, 480), $urandom_range(1, 31));
      end else if (kind < 46) begin
        write_check(17'h10, submit_word(
                    ($urandom_range(
                        3
                    ) == 0) ? p : p % 4,
                    ($urandom_range(
                        9
                    ) == 0) ? $urandom_range(
                        63
                    ) : $urandom_range(
                        1, 32
                    ),
                    1'($urandom),
                    16'($urandom)
                    ));
      end else if (kind < 62) begin
        write_check(random_edge_addr(), $urandom);
      end else if (kind < 72) begin
        read_check(random_edge_addr());
      end else if (kind < 82) begin
        addr = 17'(4 * $urandom_range(15));
        read_check(addr);
      end else if (kind < 86) begin
        read_check(prof_addr(p, $urandom_range(7)));
      end else if (kind < 92) begin
        if (model_queue.size() != 0 && model_queue[0].taken) begin
          retire_head(1'($urandom), $urandom_range(3) == 0, $urandom_range(3) == 0);
        end
      end else if (kind < 95) begin
        write_check(17'h1C, 32'($urandom));
      end else if (kind < 98) begin
        write_check(17'h18, 32'($urandom));
        irq_check();
      end else begin
        write_check(17'h08, 32'($urandom_range(3) == 0));
      end
    end
    read_all_registers();
    irq_check();
    run_ops();
  endtask

  // Register, descriptor, memory and submission traffic for the streaming
  // master. Busy and retirements stay still, so the model predicts every read.
  function automatic void stream_traffic(int unsigned operations);
    int unsigned kind;
    int unsigned p;
    int unsigned field;
    logic [16:0] addr;
    for (int unsigned op = 0; op < operations; op++) begin
      kind = $urandom_range(99);
      p    = $urandom_range(7);
      if (kind < 25) begin
        read_check(17'(4 * $urandom_range(15)));
      end else if (kind < 35) begin
        read_check(prof_addr(p, $urandom_range(7)));
      end else if (kind < 48) begin
        read_check(random_edge_addr());
      end else if (kind < 60) begin
        write_check(random_edge_addr(), $urandom);
      end else if (kind < 70) begin
        field = $urandom_range(5);
        write_check(prof_addr(p, field), random_field(field));
      end else if (kind < 76) begin
        write_check(prof_addr(p, 6), 32'($urandom_range(2) != 0));
      end else if (kind < 82) begin
        write_check(17'h10, submit_word(p % 4, $urandom_range(1, 32), 1'($urandom), 16'($urandom)));
      end else if (kind < 92) begin
        // Read-back right behind the write
        addr = ($urandom_range(2) == 0) ? 17'h18 : 17'h1C;
        write_check(addr, 32'($urandom));
        read_check(addr);
      end else if (kind < 95) begin
        write_check(17'h08, 32'($urandom_range(3) == 0));
      end else begin
        addr = random_edge_addr();
        write_check(addr, $urandom);
        read_check(addr);
      end
    end
  endfunction

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    passed         = 0;
    failed         = 0;
    ram_writes     = 0;
    jobs_taken     = 0;
    take_percent   = 50;
    max_delay      = 2;
    retire_on_exec = 1'b0;
    retire_drive   = '0;
    busy           = 3'b000;
    axil_req       = '0;
    rst_n          = 1'b1;
    model_reset();
    for (int e = 0; e < NumEdges; e++) begin
      edge_ram[e]   = '0;
      model_edge[e] = '0;
      for (int t = 0; t < NumIters; t++) begin
        wt_ram[t][e]   = '0;
        model_wt[t][e] = '0;
      end
    end
    model_ram_writes = 0;

    // Reset starts high and falls at 1 ns, because a reset that starts low
    // has no edge and the asynchronous reset would never fire
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    run_ops();
    test_same_cycle(32'h0A);
    run_ops();
    test_same_cycle(32'h15);
    run_ops();
    test_set_valid_checks();
    run_ops();
    test_submit_and_lock();
    run_ops();
    test_irq_and_clear();
    run_ops();
    random_traffic(RandomOps);
    max_delay = 0;
    random_traffic(RandomOps / 4);
    // Streaming bursts, BREADY held high or random
    for (int unsigned burst = 0; burst < StreamBursts; burst++) begin
      busy = 3'($urandom);
      stream_traffic(StreamOps);
      run_stream(burst[0] ? 60 : 100);
      read_all_registers();
      irq_check();
      for (int unsigned j = 0; j < model_queue.size(); j++) begin
        wait_taken();
        retire_head(1'($urandom), $urandom_range(3) == 0, $urandom_range(3) == 0);
      end
      run_ops();
    end
    check(ram_writes == model_ram_writes, $sformatf(
          "memory writes %0d expected %0d", ram_writes, model_ram_writes));
    test_reset_midway();
    run_ops();
    test_reset_release();
    run_ops();
    check(jobs_taken > 100, $sformatf("jobs taken %0d", jobs_taken));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "csr testbench failed");
    end
    $finish;
  end

  // Watchdog
  longint unsigned cycles;

  initial cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > 2_000_000) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "csr testbench timed out");
    end
  end

endmodule
