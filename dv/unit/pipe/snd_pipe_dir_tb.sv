// ============================================================================
// snd_pipe_dir_tb.sv : directed line pipeline cases with resource limits
// ============================================================================

module snd_pipe_dir_tb;

  import snd_pipe_tb_pkg::*;
  import snd_ecc_model_pkg::*;

  localparam int ROB_SLOTS = 80;
  localparam int TAGS = 1024;
  localparam int ACCEPT_BOUND = 4;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int cyc = 0;
  int watchdog = 100000;
  int errors = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc >= watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $finish;
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // ==========================================================================
  // Device under test and scheduler model
  // ==========================================================================

  logic         cfg_strict = 1'b0;
  logic         cfg_ue_error = 1'b0;
  logic         cfg_demand_scrub = 1'b1;
  logic         cfg_ecc_x8 = 1'b0;
  logic [ 15:0] cfg_wb_delay = 16'd3000;
  logic         cfg_mark_valid = 1'b0;
  logic [  3:0] cfg_mark_device = 4'd0;
  logic         cfg_retain_enable = 1'b0;
  logic [  7:0] cfg_retain_min_ops = 8'd2;
  logic [  6:0] cfg_yield_ops = 7'd64;
  logic         cfg_admit_enable = 1'b0;
  logic [ 31:0] cfg_limit_lines = '1;

  logic         amo_valid = 1'b0;
  logic         amo_ready;
  logic [ 32:0] amo_line;
  logic [  5:0] amo_offset;
  logic [  3:0] amo_op;
  logic [  2:0] amo_size;
  logic [  9:0] amo_tag;
  logic [127:0] amo_operand0;
  logic [127:0] amo_operand1;
  logic [127:0] amo_operand2;
  logic [127:0] amo_operand3;
  logic [  7:0] amo_src;
  logic [  1:0] amo_class;
  logic [  3:0] amo_pop;
  logic         rd_valid = 1'b0;
  logic         rd_ready;
  logic [ 32:0] rd_line;
  logic [  6:0] rd_rob;
  logic         wr_valid = 1'b0;
  logic         wr_ready;
  logic [ 32:0] wr_line;
  logic [511:0] wr_data;
  logic [ 63:0] wr_strb;
  logic         wr_accept;
  logic         scrub_valid = 1'b0;
  logic         scrub_ready;
  logic [ 32:0] scrub_line;
  logic         rob_wr_valid;
  logic [  6:0] rob_wr_slot;
  logic [511:0] rob_wr_data;
  logic         rob_wr_poison;
  logic         rob_wr_error;
  logic         rob_wr_keep;
  logic         rob_back_valid;
  logic [  6:0] rob_back_slot;
  logic [511:0] rob_back_data;
  logic         rsp_valid;
  logic         rsp_ready = 1'b1;
  logic [  9:0] rsp_tag;
  logic [127:0] rsp_data;
  logic [  1:0] rsp_status;
  logic [  7:0] rsp_src;
  logic [  1:0] rsp_class;
  logic         err_valid;
  logic [ 32:0] err_line;
  logic [  1:0] err_status;
  logic [  3:0] err_device;
  logic         err_patrol;
  logic         err_x8;
  logic         acc_valid;
  logic [  2:0] acc_kind;
  logic [ 32:0] acc_line;
  logic [  5:0] acc_offset;
  logic [  3:0] acc_op;
  logic [  2:0] acc_size;
  logic [  9:0] acc_ref;
  logic [127:0] acc_operand0;
  logic [127:0] acc_operand1;
  logic [127:0] acc_operand2;
  logic [127:0] acc_operand3;
  logic [511:0] acc_wdata;
  logic [ 63:0] acc_wstrb;
  logic [  7:0] acc_src;
  logic [  1:0] acc_class;
  logic         ret_lookup_valid;
  logic         ret_hit_valid;
  logic [ 32:0] ret_line;
  logic [  6:0] ret_id;
  logic         ret_repair_valid;
  logic         sch_rd_cmd_valid;
  logic [ 32:0] sch_rd_cmd_addr;
  logic [  6:0] sch_rd_cmd_id;
  logic         sch_rd_credit;
  logic         sch_wr_cmd_valid;
  logic [ 32:0] sch_wr_cmd_addr;
  logic [  6:0] sch_wr_cmd_id;
  logic [639:0] sch_wr_cmd_data;
  logic         sch_wr_credit;
  logic         sch_rd_data_valid;
  logic [  6:0] sch_rd_data_id;
  logic [639:0] sch_rd_data;
  logic         sch_wr_done_valid;
  logic [  6:0] sch_wr_done_id;

  snd_pipe #(
      .SUB(0)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_strict       (cfg_strict),
      .cfg_ue_error     (cfg_ue_error),
      .cfg_demand_scrub (cfg_demand_scrub),
      .cfg_ecc_x8       (cfg_ecc_x8),
      .cfg_wb_delay     (cfg_wb_delay),
      .cfg_mark_valid   (cfg_mark_valid),
      .cfg_mark_device  (cfg_mark_device),
      .cfg_retain_enable (cfg_retain_enable),
      .cfg_retain_min_ops(cfg_retain_min_ops),
      .cfg_yield_ops    (cfg_yield_ops),
      .cfg_admit_enable (cfg_admit_enable),
      .cfg_limit_lines  (cfg_limit_lines),
      .amo_valid        (amo_valid),
      .amo_ready        (amo_ready),
      .amo_line         (amo_line),
      .amo_offset       (amo_offset),
      .amo_op           (amo_op),
      .amo_size         (amo_size),
      .amo_tag          (amo_tag),
      .amo_operand0     (amo_operand0),
      .amo_operand1     (amo_operand1),
      .amo_operand2     (amo_operand2),
      .amo_operand3     (amo_operand3),
      .amo_src          (amo_src),
      .amo_class        (amo_class),
      .amo_pop          (amo_pop),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_line          (rd_line),
      .rd_rob           (rd_rob),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_line          (wr_line),
      .wr_data          (wr_data),
      .wr_strb          (wr_strb),
      .wr_accept        (wr_accept),
      .scrub_valid      (scrub_valid),
      .scrub_ready      (scrub_ready),
      .scrub_line       (scrub_line),
      .rob_wr_valid     (rob_wr_valid),
      .rob_wr_slot      (rob_wr_slot),
      .rob_wr_data      (rob_wr_data),
      .rob_wr_poison    (rob_wr_poison),
      .rob_wr_error     (rob_wr_error),
      .rob_wr_keep      (rob_wr_keep),
      .rob_back_valid   (rob_back_valid),
      .rob_back_slot    (rob_back_slot),
      .rob_back_data    (rob_back_data),
      .rsp_valid        (rsp_valid),
      .rsp_ready        (rsp_ready),
      .rsp_tag          (rsp_tag),
      .rsp_data         (rsp_data),
      .rsp_status       (rsp_status),
      .rsp_src          (rsp_src),
      .rsp_class        (rsp_class),
      .err_valid        (err_valid),
      .err_line         (err_line),
      .err_status       (err_status),
      .err_device       (err_device),
      .err_patrol       (err_patrol),
      .err_x8           (err_x8),
      .acc_valid        (acc_valid),
      .acc_kind         (acc_kind),
      .acc_line         (acc_line),
      .acc_offset       (acc_offset),
      .acc_op           (acc_op),
      .acc_size         (acc_size),
      .acc_ref          (acc_ref),
      .acc_operand0     (acc_operand0),
      .acc_operand1     (acc_operand1),
      .acc_operand2     (acc_operand2),
      .acc_operand3     (acc_operand3),
      .acc_wdata        (acc_wdata),
      .acc_wstrb        (acc_wstrb),
      .acc_src          (acc_src),
      .acc_class        (acc_class),
      .ret_lookup_valid (ret_lookup_valid),
      .ret_hit_valid    (ret_hit_valid),
      .ret_line         (ret_line),
      .ret_id           (ret_id),
      .ret_repair_valid (ret_repair_valid),
      .sch_rd_cmd_valid (sch_rd_cmd_valid),
      .sch_rd_cmd_addr  (sch_rd_cmd_addr),
      .sch_rd_cmd_id    (sch_rd_cmd_id),
      .sch_rd_credit    (sch_rd_credit),
      .sch_wr_cmd_valid (sch_wr_cmd_valid),
      .sch_wr_cmd_addr  (sch_wr_cmd_addr),
      .sch_wr_cmd_id    (sch_wr_cmd_id),
      .sch_wr_cmd_data  (sch_wr_cmd_data),
      .sch_wr_credit    (sch_wr_credit),
      .sch_rd_data_valid(sch_rd_data_valid),
      .sch_rd_data_id   (sch_rd_data_id),
      .sch_rd_data      (sch_rd_data),
      .sch_wr_done_valid(sch_wr_done_valid),
      .sch_wr_done_id   (sch_wr_done_id)
  );

  snd_pipe_dram u_dram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_cmd_valid (sch_rd_cmd_valid),
      .rd_cmd_addr  (sch_rd_cmd_addr),
      .rd_cmd_id    (sch_rd_cmd_id),
      .rd_credit    (sch_rd_credit),
      .wr_cmd_valid (sch_wr_cmd_valid),
      .wr_cmd_addr  (sch_wr_cmd_addr),
      .wr_cmd_id    (sch_wr_cmd_id),
      .wr_cmd_data  (sch_wr_cmd_data),
      .wr_credit    (sch_wr_credit),
      .rd_data_valid(sch_rd_data_valid),
      .rd_data_id   (sch_rd_data_id),
      .rd_data      (sch_rd_data),
      .wr_done_valid(sch_wr_done_valid),
      .wr_done_id   (sch_wr_done_id),
      .mark_valid   (cfg_mark_valid),
      .mark_device  (cfg_mark_device)
  );

  // ==========================================================================
  // Request sources
  // ==========================================================================

  amo_req_t   amo_q     [$];
  rd_req_t    rd_q      [$];
  wr_req_t    wr_q      [$];
  line_addr_t scrub_q   [$];

  amo_req_t   amo_sent  [$];
  rd_req_t    rd_sent   [$];
  wr_req_t    wr_sent   [$];
  line_addr_t scrub_sent[$];

  int         amo_handshake[int];
  int         amo_accepted [int];

  // Each source presents its head every cycle, no gaps. Atomics are of
  // class 0, and the driver counts the places of its intake as the port
  // does: taken at the handshake, given back by amo_pop.
  localparam int CLASS_PLACES = 4;
  int amo_places = 0;

  assign amo_src   = 8'd0;
  assign amo_class = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      amo_valid   <= 1'b0;
      rd_valid    <= 1'b0;
      wr_valid    <= 1'b0;
      scrub_valid <= 1'b0;
      amo_places = 0;
    end else begin
      if (amo_valid && amo_ready) begin
        amo_sent.push_back(amo_q.pop_front());
        amo_handshake[amo_tag] = cyc;
        amo_places++;
      end
      if (amo_pop[0]) amo_places--;
      if (rd_valid && rd_ready) rd_sent.push_back(rd_q.pop_front());
      if (wr_valid && wr_ready) wr_sent.push_back(wr_q.pop_front());
      if (scrub_valid && scrub_ready) scrub_sent.push_back(scrub_q.pop_front());

      amo_valid <= (amo_q.size() != 0) && (amo_places < CLASS_PLACES);
      if (amo_q.size() != 0) begin
        amo_line     <= amo_q[0].line;
        amo_offset   <= amo_q[0].offset;
        amo_op       <= amo_q[0].op;
        amo_size     <= amo_q[0].size;
        amo_tag      <= amo_q[0].tag;
        amo_operand0 <= amo_q[0].operand0;
        amo_operand1 <= amo_q[0].operand1;
        amo_operand2 <= amo_q[0].operand2;
        amo_operand3 <= amo_q[0].operand3;
      end
      rd_valid <= (rd_q.size() != 0);
      if (rd_q.size() != 0) begin
        rd_line <= rd_q[0].line;
        rd_rob  <= rd_q[0].rob;
      end
      wr_valid <= (wr_q.size() != 0);
      if (wr_q.size() != 0) begin
        wr_line <= wr_q[0].line;
        wr_data <= wr_q[0].data;
        wr_strb <= wr_q[0].strb;
      end
      scrub_valid <= (scrub_q.size() != 0);
      if (scrub_q.size() != 0) scrub_line <= scrub_q[0];
    end
  end

  bit tag_busy[TAGS];
  bit rob_busy[ROB_SLOTS];
  int next_tag = 0;
  int next_rob = 0;

  task automatic get_tag(output bit [9:0] tag);
    int tries = 0;
    while (tag_busy[next_tag]) begin
      next_tag = (next_tag + 1) % TAGS;
      if (++tries == TAGS) begin
        @(posedge clk);
        tries = 0;
      end
    end
    tag_busy[next_tag] = 1;
    tag = next_tag[9:0];
    next_tag = (next_tag + 1) % TAGS;
  endtask

  task automatic get_rob(output bit [6:0] rob);
    int tries = 0;
    while (rob_busy[next_rob]) begin
      next_rob = (next_rob + 1) % ROB_SLOTS;
      if (++tries == ROB_SLOTS) begin
        @(posedge clk);
        tries = 0;
      end
    end
    rob_busy[next_rob] = 1;
    rob = next_rob[6:0];
    next_rob = (next_rob + 1) % ROB_SLOTS;
  endtask

  task automatic send_amo(line_addr_t line, int offset, int op, opnd_t operand, output bit [9:0] tag);
    amo_req_t r;
    get_tag(tag);
    r.line     = line;
    r.offset   = offset[5:0];
    r.op       = op[3:0];
    r.size     = 3'd3;
    r.tag      = tag;
    r.operand0 = operand;
    r.operand1 = '0;
    amo_q.push_back(r);
  endtask

  task automatic send_read(line_addr_t line);
    rd_req_t r;
    get_rob(r.rob);
    r.line = line;
    rd_q.push_back(r);
  endtask

  task automatic send_write(line_addr_t line, bit [511:0] data, bit [63:0] strb);
    wr_req_t r;
    r.line = line;
    r.data = data;
    r.strb = strb;
    wr_q.push_back(r);
  endtask

  // ==========================================================================
  // Reference model at the accept interface
  // ==========================================================================

  bit [511:0] ref_data  [line_addr_t];
  bit         ref_poison[line_addr_t];

  typedef struct {
    opnd_t data;
    int    status;
  } exp_rsp_t;

  exp_rsp_t exp_rsp   [int];
  bit [511:0] exp_rob [int];
  bit [511:0] rob_kept[int];
  int       n_acc = 0;
  int       n_rsp = 0;
  int       n_rob = 0;

  function automatic void touch(line_addr_t line);
    int status;
    bit [511:0] data;
    int device;
    bit marked;
    if (ref_data.exists(line)) return;
    decode(u_dram.stored(line), 1'b0, 0, status, data, device, marked);
    ref_data[line]   = data;
    ref_poison[line] = (status == DEC_UE) || (status == DEC_POISON);
  endfunction

  always @(posedge clk) begin
    if (rst_n && acc_valid) begin
      line_addr_t line;
      line = acc_line;
      n_acc++;
      touch(line);
      case (int'(acc_kind))
        KIND_AMO: begin
          amo_req_t r;
          exp_rsp_t e;
          opnd_t old;
          opnd_t nv;
          if (amo_sent.size() == 0) begin
            fail("atomic accepted that was never sent");
          end else begin
            r = amo_sent.pop_front();
            if (r.tag != acc_ref || r.line != acc_line || r.offset != acc_offset || r.op != acc_op) begin
              fail($sformatf("atomic accepted out of order: tag %0d, expected %0d", acc_ref, r.tag));
            end
          end
          amo_accepted[acc_ref] = cyc;
          old = opnd_t'(ref_data[line][8*acc_offset+:64]);
          e.data = old;
          e.status = ref_poison[line] ? ST_POISON : ST_OKAY;
          if (!ref_poison[line]) begin
            nv = (acc_op == OP_SWAP) ? acc_operand0 : opnd_t'(old[63:0] + acc_operand0[63:0]);
            ref_data[line][8*acc_offset+:64] = nv[63:0];
          end
          if (exp_rsp.exists(acc_ref)) fail($sformatf("tag %0d accepted twice", acc_ref));
          exp_rsp[acc_ref] = e;
        end
        KIND_READ: begin
          rd_req_t r;
          if (rd_sent.size() == 0) fail("read accepted that was never sent");
          else begin
            r = rd_sent.pop_front();
            if (r.line != acc_line || r.rob != acc_ref[6:0]) fail("read accepted out of order");
          end
          if (ref_poison[line]) fail("test reads a poisoned line it did not plan");
          exp_rob[acc_ref] = ref_data[line];
        end
        KIND_PWRITE, KIND_FWRITE: begin
          wr_req_t r;
          if (wr_sent.size() == 0) fail("write accepted that was never sent");
          else begin
            r = wr_sent.pop_front();
            if (r.line != acc_line || r.strb != acc_wstrb) fail("write accepted out of order");
          end
          for (int i = 0; i < 64; i++) begin
            if (acc_wstrb[i]) ref_data[line][8*i+:8] = acc_wdata[8*i+:8];
          end
          if (acc_kind == KIND_FWRITE) ref_poison[line] = 0;
        end
        KIND_SCRUB: begin
          if (scrub_sent.size() == 0) fail("scrub accepted that was never sent");
          else if (scrub_sent.pop_front() != acc_line) fail("scrub accepted out of order");
        end
        default: fail($sformatf("unknown request kind %0d accepted", acc_kind));
      endcase
    end
  end

  // ==========================================================================
  // Output checks
  // ==========================================================================

  // Lines whose next read is issued for a scrub request
  bit patrol_next[line_addr_t];
  int n_events = 0;
  int n_patrol = 0;
  int events_of[line_addr_t];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid && rsp_ready) begin
        n_rsp++;
        if (!exp_rsp.exists(rsp_tag)) begin
          fail($sformatf("response for tag %0d with no request outstanding", rsp_tag));
        end else begin
          if (rsp_data != exp_rsp[rsp_tag].data || rsp_status != exp_rsp[rsp_tag].status[1:0]) begin
            fail($sformatf("tag %0d: response %h status %0d, expected %h status %0d", rsp_tag, rsp_data, rsp_status,
                           exp_rsp[rsp_tag].data, exp_rsp[rsp_tag].status));
          end
          exp_rsp.delete(rsp_tag);
          tag_busy[rsp_tag] = 0;
        end
      end

      if (rob_wr_valid) begin
        n_rob++;
        if (!exp_rob.exists(rob_wr_slot)) begin
          fail($sformatf("reorder slot %0d written with no read outstanding", rob_wr_slot));
        end else begin
          if (rob_wr_poison || rob_wr_error || rob_wr_data != exp_rob[rob_wr_slot]) begin
            fail($sformatf("slot %0d: read data or status differ", rob_wr_slot));
          end
          exp_rob.delete(rob_wr_slot);
          if (rob_wr_keep) rob_kept[rob_wr_slot] = rob_wr_data;
          else rob_busy[rob_wr_slot] = 0;
        end
      end

      if (err_valid) begin
        bit expect_patrol;
        n_events++;
        if (u_dram.events.size() == 0) begin
          fail($sformatf("error event for line %h with no error injected", err_line));
        end else begin
          event_t ev;
          ev = u_dram.events.pop_front();
          if (err_line != ev.line || err_status != ev.status[1:0] || err_x8 !== cfg_ecc_x8 ||
              (ev.status == DEC_CORRECTED && err_device != ev.device[3:0])) begin
            fail($sformatf("error event %h/%0d/%0d, expected %h/%0d/%0d", err_line, err_status, err_device, ev.line,
                           ev.status, ev.device));
          end
        end
        expect_patrol = patrol_next.exists(err_line) && patrol_next[err_line];
        if (err_patrol != expect_patrol) begin
          fail($sformatf("error event %0d of line %h reports source %s, expected %s", events_of[err_line] + 1,
                         err_line, err_patrol ? "patrol" : "demand", expect_patrol ? "patrol" : "demand"));
        end
        if (err_patrol) n_patrol++;
        patrol_next[err_line] = 0;
        events_of[err_line] = events_of.exists(err_line) ? events_of[err_line] + 1 : 1;
      end
    end
  end

  // ==========================================================================
  // Reorder slots kept for held lines
  // ==========================================================================

  // A kept slot is read back once, its line arriving in the second cycle
  // after the request, with noise from the cycle count in other cycles
  bit         back_d1_valid = 1'b0;
  bit [511:0] back_d1_data;

  always @(posedge clk) begin
    back_d1_valid <= 1'b0;
    rob_back_data <= back_d1_valid ? back_d1_data : {16{32'(cyc) * 32'h9e37_79b9}};
    if (rst_n && rob_back_valid) begin
      if (!rob_kept.exists(rob_back_slot)) begin
        fail($sformatf("read-back of reorder slot %0d, which is not kept", rob_back_slot));
      end else begin
        back_d1_valid <= 1'b1;
        back_d1_data  <= rob_kept[rob_back_slot];
        rob_kept.delete(rob_back_slot);
        rob_busy[rob_back_slot] = 0;
      end
    end
  end

  // ==========================================================================
  // Waits and the final memory check
  // ==========================================================================

  function automatic bit engine_idle();
    for (int e = 0; e < 128; e++) begin
      if (u_dut.u_tracker.u_table.ent_state_q[e] != 0) return 0;
    end
    return 1;
  endfunction

  task automatic drain(int limit = 20000);
    int start = cyc;
    while ((amo_q.size() || rd_q.size() || wr_q.size() || scrub_q.size() || amo_sent.size() || rd_sent.size() ||
            wr_sent.size() || scrub_sent.size() || exp_rsp.size() || exp_rob.size() || !engine_idle() ||
            u_dram.outstanding()) && (cyc - start < limit)) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (cyc - start >= limit) begin
      fail($sformatf("no quiescence after %0d cycles: %0d responses, %0d reads outstanding", limit, exp_rsp.size(),
                     exp_rob.size()));
    end
  endtask

  task automatic wait_accepted(int limit = 5000);
    int start = cyc;
    while ((amo_q.size() || rd_q.size() || wr_q.size() || scrub_q.size() || amo_sent.size() || rd_sent.size() ||
            wr_sent.size() || scrub_sent.size()) && (cyc - start < limit)) begin
      @(posedge clk);
    end
    if (cyc - start >= limit) fail("requests not accepted in time");
  endtask

  task automatic wait_responses(int limit = 5000);
    int start = cyc;
    while ((amo_q.size() || amo_sent.size() || exp_rsp.size()) && (cyc - start < limit)) @(posedge clk);
    if (cyc - start >= limit) fail("responses missing");
    @(posedge clk);
  endtask

  task automatic check_memory();
    foreach (ref_data[line]) begin
      int status;
      bit [511:0] data;
      int device;
      bit marked;
      decode(u_dram.stored(line), 1'b0, 0, status, data, device, marked);
      if (status != DEC_CLEAN) fail($sformatf("line %h decodes with status %0d in memory", line, status));
      if (data != ref_data[line]) fail($sformatf("line %h: data in memory differs from the reference", line));
    end
  endtask

  function automatic bit [511:0] pattern(int seed);
    bit [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = 32'h1234_5678 * (seed + 1) + i;
    return d;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Error events carry their source: patrol for a read issued for a scrub,
  // demand for every other read, re-reads of a line included
  task automatic test_patrol_source();
    line_addr_t demand_base = 33'h0_0011_0000;
    line_addr_t scrub_base = 33'h0_0011_1000;
    line_addr_t mixed_base = 33'h0_0011_2000;
    bit [9:0] tag;
    cfg_strict <= 1'b1;
    u_dram.ce_pct = 100;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 40;

    // Strict mode takes one op per fill, so the second op re-reads the line
    for (int i = 0; i < 6; i++) begin
      send_amo(demand_base + i, 0, OP_ADD, 1, tag);
      send_amo(demand_base + i, 8, OP_ADD, 2, tag);
    end
    for (int i = 0; i < 4; i++) begin
      patrol_next[scrub_base + i] = 1;
      scrub_q.push_back(scrub_base + i);
    end
    drain();

    // A scrub read first, then ops that need re-reads
    for (int i = 0; i < 4; i++) begin
      patrol_next[mixed_base + i] = 1;
      scrub_q.push_back(mixed_base + i);
      wait_accepted();
      send_amo(mixed_base + i, 0, OP_ADD, 3, tag);
      send_amo(mixed_base + i, 8, OP_SWAP, 4, tag);
    end
    drain();
    u_dram.ce_pct = 0;
    cfg_strict <= 1'b0;

    for (int i = 0; i < 6; i++) begin
      if (!events_of.exists(demand_base + i) || events_of[demand_base + i] < 2) begin
        fail($sformatf("line %h was not re-read with an error as the test intends", demand_base + i));
      end
    end
    $display("MEASURE patrol_source: %0d error events, %0d from patrol reads (8 expected)", n_events, n_patrol);
    if (n_patrol != 8) fail("patrol events missing");
  endtask

  // Atomics that hit a line in a context are accepted while every tracker
  // entry is held, because a hit needs no entry
  task automatic test_hit_entries_full();
    line_addr_t hot = 33'h0_0012_0000;
    line_addr_t read_base = 33'h0_0012_1000;
    line_addr_t miss_base = 33'h0_0012_2000;
    bit [9:0] tag;
    int worst = 0;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 20;
    send_amo(hot, 0, OP_SWAP, 5, tag);
    wait_responses();

    // Stalled responses keep the hot line in its context
    rsp_ready <= 1'b0;
    for (int k = 0; k < 16; k++) send_amo(hot, 8 * (k % 8), OP_ADD, k + 1, tag);
    wait_accepted();

    // The other 127 entries: lone reads and atomic misses on a slow read
    u_dram.rd_lat_min = 600;
    u_dram.rd_lat_max = 600;
    for (int i = 0; i < ROB_SLOTS; i++) send_read(read_base + i);
    for (int i = 0; i < 127 - ROB_SLOTS; i++) send_amo(miss_base + i, 0, OP_ADD, i, tag);
    wait_accepted();
    repeat (4) @(posedge clk);
    if (u_dut.u_tracker.trk_entry_free) fail("a tracker entry is free, which the test does not intend");

    for (int k = 0; k < 8; k++) begin
      int lat;
      send_amo(hot, 8 * k, OP_ADD, 100 + k, tag);
      wait_accepted(1000);
      lat = amo_accepted.exists(tag) ? amo_accepted[tag] - amo_handshake[tag] : 1000;
      $display("hit accepted %0d cycles after its handshake with every entry held", lat);
      if (lat > worst) worst = lat;
      repeat (3) @(posedge clk);
    end
    $display("MEASURE hit_entries_full: worst %0d cycles from handshake to acceptance (bound %0d)", worst,
             ACCEPT_BOUND);
    if (worst > ACCEPT_BOUND) fail("a hit waited for a tracker entry it does not need");
    rsp_ready <= 1'b1;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 40;
    drain();
  endtask

  // Corrected lone reads with no context free take a buffer in the same
  // cycles as write misses, and later while bank 0 has no buffer left
  int alloc_meet = 0;
  int alloc_one_bank = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_tracker.tk_alloc_lone_ok) begin
      if (u_dut.u_tracker.tk_alloc_buf || u_dut.u_tracker.tk_alloc_save_ok || u_dut.u_tracker.tk_alloc_reread_ok)
        alloc_meet++;
      if (u_dut.u_tracker.tk_bank_has == 2'b10) alloc_one_bank++;
    end
  end

  task automatic test_alloc_bank();
    line_addr_t hot_base = 33'h0_0013_0000;
    line_addr_t lone_base = 33'h0_0013_1000;
    line_addr_t write_base = 33'h0_0013_2000;
    bit [9:0] tag;
    int start;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 20;

    // Every context holds a line whose ops wait on stalled responses
    rsp_ready <= 1'b0;
    for (int h = 0; h < 4; h++) begin
      for (int k = 0; k < 12; k++) send_amo(hot_base + h, 8 * (k % 8), OP_ADD, k + 1, tag);
    end
    start = cyc;
    while (u_dut.u_tracker.tk_ctx_free != 4'b0000 && cyc - start < 2000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (u_dut.u_tracker.tk_ctx_free != 4'b0000) fail("contexts not all busy as the test intends");

    // Lone corrected fills meet a stream of write misses
    u_dram.ce_pct = 100;
    u_dram.rd_lat_min = 60;
    u_dram.rd_lat_max = 60;
    for (int i = 0; i < 8; i++) send_read(lone_base + i);
    repeat (58) @(posedge clk);
    for (int i = 0; i < 36; i++) send_write(write_base + i, pattern(i), 64'h0000_ff00_0000_00ff);
    wait_accepted();
    repeat (80) @(posedge clk);
    $display("MEASURE alloc_bank: %0d lone-fill allocations met another allocation", alloc_meet);
    if (alloc_meet == 0) fail("no lone-fill allocation met another one as the test intends");

    // Bank 0 is now full, and corrected lone fills take bank 1
    if (u_dut.u_tracker.tk_bank_has != 2'b10) begin
      fail($sformatf("free banks %b, the test intends bank 0 full", u_dut.u_tracker.tk_bank_has));
    end
    for (int i = 8; i < 16; i++) send_read(lone_base + i);
    wait_accepted();
    repeat (100) @(posedge clk);
    $display("MEASURE alloc_bank: %0d lone-fill allocations with one bank full", alloc_one_bank);
    if (alloc_one_bank == 0) fail("no lone-fill allocation with one bank full as the test intends");

    u_dram.ce_pct = 0;
    rsp_ready <= 1'b1;
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "patrol_source";
    void'($value$plusargs("watchdog=%d", watchdog));

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (100) @(posedge clk);

    case (test_name)
      "patrol_source":    test_patrol_source();
      "hit_entries_full": test_hit_entries_full();
      "alloc_bank":       test_alloc_bank();
      default:            fail({"unknown test ", test_name});
    endcase

    drain();
    cfg_wb_delay <= 16'd0;
    drain();
    check_memory();
    if (u_dram.errors != 0) errors += u_dram.errors;
    if (rob_kept.size() != 0) fail($sformatf("%0d reorder slots kept and never read back", rob_kept.size()));
    $display("%0d accepted, %0d responses, %0d reads returned, %0d DRAM reads, %0d DRAM writes", n_acc, n_rsp, n_rob,
             u_dram.reads, u_dram.writes);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
