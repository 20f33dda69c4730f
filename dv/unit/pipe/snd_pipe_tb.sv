// ============================================================================
// snd_pipe_tb.sv : line pipeline against a scheduler model and a reference
// ============================================================================

module snd_pipe_tb;

  import snd_pipe_tb_pkg::*;
  import snd_ecc_model_pkg::*;

  import "DPI-C" function int unsigned snd_fp_add32(input int unsigned a, input int unsigned b);
  import "DPI-C" function longint unsigned snd_fp_add64(input longint unsigned a, input longint unsigned b);

  localparam int ROB_SLOTS = 80;
  localparam int TAGS = 1024;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int cyc = 0;
  int watchdog = 200000;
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
  // Device under test
  // ==========================================================================

  logic         cfg_strict = 1'b0;
  logic         cfg_ue_error = 1'b0;
  logic         cfg_demand_scrub = 1'b1;
  logic         cfg_ecc_x8 = 1'b0;
  logic [ 15:0] cfg_wb_delay = 16'd64;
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

  amo_req_t amo_q[$];
  rd_req_t  rd_q[$];
  wr_req_t  wr_q[$];
  line_addr_t scrub_q[$];

  // Sent requests in source order, matched at the accept interface
  amo_req_t amo_sent[$];
  rd_req_t  rd_sent[$];
  wr_req_t  wr_sent[$];
  line_addr_t scrub_sent[$];

  int  gap_pct = 0;
  int  amo_sent_cycle[int];

  // The atomic driver stands for the port: it counts the places of each
  // class intake, taken at the handshake and given back by amo_pop, and
  // presents the oldest request whose class has a place, so each class
  // keeps its own order
  localparam int CLASS_PLACES = 4;
  int  amo_places[4];
  int  amo_pick = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      amo_valid   <= 1'b0;
      rd_valid    <= 1'b0;
      wr_valid    <= 1'b0;
      scrub_valid <= 1'b0;
      foreach (amo_places[c]) amo_places[c] = 0;
      amo_pick = -1;
    end else begin
      if (amo_valid && amo_ready) begin
        amo_sent.push_back(amo_q[amo_pick]);
        amo_q.delete(amo_pick);
        amo_sent_cycle[amo_tag] = cyc;
        amo_places[amo_class]++;
      end
      for (int c = 0; c < 4; c++) begin
        if (amo_pop[c]) amo_places[c]--;
      end
      if (rd_valid && rd_ready) rd_sent.push_back(rd_q.pop_front());
      if (wr_valid && wr_ready) wr_sent.push_back(wr_q.pop_front());
      if (scrub_valid && scrub_ready) scrub_sent.push_back(scrub_q.pop_front());

      amo_pick = -1;
      foreach (amo_q[i]) begin
        if (amo_places[amo_q[i].cls] < CLASS_PLACES) begin
          amo_pick = i;
          break;
        end
      end
      amo_valid <= (amo_pick >= 0) && ($urandom_range(99) >= gap_pct);
      if (amo_pick >= 0) begin
        amo_line     <= amo_q[amo_pick].line;
        amo_offset   <= amo_q[amo_pick].offset;
        amo_op       <= amo_q[amo_pick].op;
        amo_size     <= amo_q[amo_pick].size;
        amo_tag      <= amo_q[amo_pick].tag;
        amo_operand0 <= amo_q[amo_pick].operand0;
        amo_operand1 <= amo_q[amo_pick].operand1;
        amo_operand2 <= amo_q[amo_pick].operand2;
        amo_operand3 <= amo_q[amo_pick].operand3;
        amo_src      <= amo_q[amo_pick].src;
        amo_class    <= amo_q[amo_pick].cls;
      end
      rd_valid <= (rd_q.size() != 0) && ($urandom_range(99) >= gap_pct);
      if (rd_q.size() != 0) begin
        rd_line <= rd_q[0].line;
        rd_rob  <= rd_q[0].rob;
      end
      wr_valid <= (wr_q.size() != 0) && ($urandom_range(99) >= gap_pct);
      if (wr_q.size() != 0) begin
        wr_line <= wr_q[0].line;
        wr_data <= wr_q[0].data;
        wr_strb <= wr_q[0].strb;
      end
      scrub_valid <= (scrub_q.size() != 0) && ($urandom_range(99) >= gap_pct);
      if (scrub_q.size() != 0) scrub_line <= scrub_q[0];
    end
  end

  // Tags and reorder slots in use
  bit tag_busy[TAGS];
  bit rob_busy[ROB_SLOTS];
  int tags_out = 0;
  int robs_out = 0;

  task automatic get_tag(output bit [9:0] tag);
    int t;
    while (tags_out >= TAGS - 8) @(posedge clk);
    t = $urandom_range(TAGS - 1);
    while (tag_busy[t]) t = (t + 1) % TAGS;
    tag_busy[t] = 1;
    tags_out++;
    tag = t[9:0];
  endtask

  task automatic get_rob(output bit [6:0] rob);
    int r;
    while (robs_out >= ROB_SLOTS) @(posedge clk);
    r = $urandom_range(ROB_SLOTS - 1);
    while (rob_busy[r]) r = (r + 1) % ROB_SLOTS;
    rob_busy[r] = 1;
    robs_out++;
    rob = r[6:0];
  endtask

  // Requester and class of the atomics sent next
  bit [7:0] amo_next_src = 8'd0;
  bit [1:0] amo_next_cls = 2'd0;

  task automatic send_amo(line_addr_t line, int offset, int op, int size, opnd_t o0, opnd_t o1,
                          output bit [9:0] tag);
    amo_req_t r;
    get_tag(tag);
    r.src      = amo_next_src;
    r.cls      = amo_next_cls;
    r.line     = line;
    r.offset   = offset[5:0];
    r.op       = op[3:0];
    r.size     = size[2:0];
    r.tag      = tag;
    r.operand0 = o0;
    r.operand1 = o1;
    amo_q.push_back(r);
  endtask

  task automatic send_read(line_addr_t line);
    rd_req_t r;
    get_rob(r.rob);
    r.line = line;
    rd_q.push_back(r);
  endtask

  task automatic send_write(line_addr_t line, line_t data, bit [63:0] strb);
    wr_req_t r;
    r.line = line;
    r.data = data;
    r.strb = strb;
    wr_q.push_back(r);
  endtask

  task automatic send_scrub(line_addr_t line);
    scrub_q.push_back(line);
  endtask

  // ==========================================================================
  // Reference model, applied in engine arrival order
  // ==========================================================================

  line_t ref_data[line_addr_t];
  bit    ref_poison[line_addr_t];

  typedef struct {
    opnd_t    data;
    int       status;
    int       accept_cycle;
    bit [7:0] src;
    bit [1:0] cls;
  } exp_rsp_t;

  typedef struct {
    line_t data;
    bit    poison;
    bit    error;
  } exp_rob_t;

  exp_rsp_t exp_rsp[int];
  exp_rob_t exp_rob[int];
  line_t rob_kept[int];
  int rsp_cycle[int];
  int amo_acc_cycle[int];

  // Statistics
  int n_acc = 0;
  int n_rsp = 0;
  int n_rob = 0;
  int n_wr_accept = 0;
  int n_kept = 0;
  int n_back = 0;

  function automatic void touch(line_addr_t line);
    int status;
    line_t data;
    int device;
    bit marked;
    if (ref_data.exists(line)) return;
    decode(u_dram.stored(line), 1'b0, 0, status, data, device, marked);
    ref_data[line]   = data;
    ref_poison[line] = (status == DEC_UE) || (status == DEC_POISON);
  endfunction

  function automatic opnd_t size_mask(int size);
    return (size == 4) ? '1 : ((opnd_t'(1) << (8 << size)) - 1);
  endfunction

  function automatic opnd_t sext(opnd_t v, int size);
    int sh = 128 - (8 << size);
    return opnd_t'($signed(v << sh) >>> sh);
  endfunction

  // New value of an atomic on its old value, and whether it writes
  function automatic void amo_result(int op, int size, opnd_t old, opnd_t o0, opnd_t o1, output opnd_t nv,
                                     output bit wr);
    opnd_t m = size_mask(size);
    opnd_t a = old & m;
    opnd_t b = o0 & m;
    wr = 1;
    case (op)
      OP_SWAP: nv = b;
      OP_ADD:  nv = (a + b) & m;
      OP_AND:  nv = a & b;
      OP_OR:   nv = a | b;
      OP_XOR:  nv = a ^ b;
      OP_MIN:  nv = ($signed(sext(a, size)) < $signed(sext(b, size))) ? a : b;
      OP_MAX:  nv = ($signed(sext(a, size)) > $signed(sext(b, size))) ? a : b;
      OP_MINU: nv = (a < b) ? a : b;
      OP_MAXU: nv = (a > b) ? a : b;
      OP_CAS: begin
        nv = o1 & m;
        wr = (a == b);
      end
      OP_FADD: begin
        if (size == 2) nv = opnd_t'(snd_fp_add32(a[31:0], b[31:0]));
        else nv = opnd_t'(snd_fp_add64(a[63:0], b[63:0]));
      end
      default: begin
        nv = a;
        wr = 0;
      end
    endcase
  endfunction

  // Vector lanes. A binary32 lane goes through the host adder. A bfloat16
  // lane is summed in binary64 and rounded once more, which gives the
  // correctly rounded sum for a format of 8 significand bits.
  function automatic bit [15:0] bf16_round(bit [63:0] d);
    bit [10:0] exp = d[62:52];
    bit [127:0] m = {75'd0, 1'b1, d[51:0]};
    int e = int'(exp) - 1023;
    int sh;
    bit [127:0] n;
    bit [127:0] r;
    bit [127:0] half;
    if (exp == 11'h7ff) return (d[51:0] != 0) ? 16'h7fc0 : {d[63], 15'h7f80};
    if (exp == 0) return {d[63], 15'h0};
    sh = 45 + ((e < -126) ? (-126 - e) : 0);
    if (sh > 100) return {d[63], 15'h0};
    n = m >> sh;
    r = m - (n << sh);
    half = 128'd1 << (sh - 1);
    if (r > half || (r == half && n[0])) n++;
    if (e < -126) return {d[63], n[14:0]};
    if (e + 127 + int'(n >> 8) >= 255) return {d[63], 15'h7f80};
    return {d[63], 15'((e + 127) * 128 + int'(n) - 128)};
  endfunction

  // Exact binary64 of a bfloat16 lane, built by hand because one simulator
  // takes shortreal as real
  function automatic bit [63:0] bf16_wide(bit [15:0] h);
    bit s = h[15];
    bit [7:0] e = h[14:7];
    bit [6:0] f = h[6:0];
    bit [6:0] ff;
    int k;
    if (e == 8'hff) return {s, 11'h7ff, f, 45'd0};
    if (e != 8'h00) return {s, 11'(e) + 11'd896, f, 45'd0};
    if (f == 7'd0) return {s, 63'd0};
    ff = f;
    k  = 0;
    while (!ff[6]) begin
      ff = ff << 1;
      k++;
    end
    return {s, 11'(896 - k), ff[5:0], 46'd0};
  endfunction

  function automatic line_t vec_result(line_t old, line_t opnd, bit bf16);
    line_t nv;
    for (int i = 0; i < 16; i++) nv[32*i+:32] = snd_fp_add32(old[32*i+:32], opnd[32*i+:32]);
    if (bf16) begin
      for (int i = 0; i < 32; i++) begin
        bit [63:0] sum = snd_fp_add64(bf16_wide(old[16*i+:16]), bf16_wide(opnd[16*i+:16]));
        nv[16*i+:16] = bf16_round(sum);
      end
    end
    return nv;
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
          opnd_t old;
          opnd_t nv;
          bit wr;
          exp_rsp_t e;
          int n;
          int first;
          n = (acc_size == SIZE_LINE) ? 0 : 1 << acc_size;
          // The oldest atomic sent of the accepted class
          first = -1;
          foreach (amo_sent[i]) begin
            if (amo_sent[i].cls == acc_class) begin
              first = i;
              break;
            end
          end
          if (first < 0) fail($sformatf("atomic of class %0d accepted that was never sent", acc_class));
          else begin
            r = amo_sent[first];
            amo_sent.delete(first);
            if (r.line != acc_line || r.offset != acc_offset || r.op != acc_op || r.size != acc_size ||
                r.tag != acc_ref || r.operand0 != acc_operand0 || r.operand1 != acc_operand1 ||
                r.src != acc_src || r.cls != acc_class ||
                (acc_size == SIZE_LINE && (r.operand2 != acc_operand2 || r.operand3 != acc_operand3))) begin
              fail($sformatf("atomic of class %0d accepted out of order: tag %0d, expected tag %0d", acc_class,
                             acc_ref, r.tag));
            end
          end
          old = opnd_t'(ref_data[line] >> (8 * acc_offset)) & size_mask(acc_size);
          e.data = old;
          e.accept_cycle = cyc;
          e.src = r.src;
          e.cls = r.cls;
          amo_acc_cycle[acc_ref] = cyc;
          if (acc_size == SIZE_LINE) e.data = '0;
          if (ref_poison[line]) begin
            e.status = cfg_ue_error ? ST_SLVERR : ST_POISON;
          end else if (acc_size == SIZE_LINE) begin
            e.status = ST_OKAY;
            ref_data[line] = vec_result(ref_data[line], {acc_operand3, acc_operand2, acc_operand1, acc_operand0},
                                        acc_op == OP_VFADDBF16);
          end else begin
            e.status = ST_OKAY;
            amo_result(acc_op, acc_size, old, acc_operand0, acc_operand1, nv, wr);
            if (wr) begin
              for (int i = 0; i < n; i++) ref_data[line][8*(acc_offset+i)+:8] = nv[8*i+:8];
            end
          end
          if (exp_rsp.exists(acc_ref)) fail($sformatf("tag %0d accepted twice", acc_ref));
          exp_rsp[acc_ref] = e;
        end
        KIND_READ: begin
          exp_rob_t e;
          rd_req_t r;
          if (rd_sent.size() == 0) fail("read accepted that was never sent");
          else begin
            r = rd_sent.pop_front();
            if (r.line != acc_line || r.rob != acc_ref[6:0]) fail("read accepted out of order");
          end
          e.data   = ref_data[line];
          e.poison = ref_poison[line] && !cfg_ue_error;
          e.error  = ref_poison[line] && cfg_ue_error;
          if (exp_rob.exists(acc_ref)) fail($sformatf("reorder slot %0d accepted twice", acc_ref));
          exp_rob[acc_ref] = e;
        end
        KIND_PWRITE, KIND_FWRITE: begin
          wr_req_t r;
          if (wr_sent.size() == 0) fail("write accepted that was never sent");
          else begin
            r = wr_sent.pop_front();
            if (r.line != acc_line || r.data != acc_wdata || r.strb != acc_wstrb) fail("write accepted out of order");
            if ((acc_kind == KIND_FWRITE) != (acc_wstrb == '1)) fail("write kind does not match its strobes");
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
  // Checks at the outputs
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_accept != (acc_valid && (acc_kind == KIND_PWRITE || acc_kind == KIND_FWRITE))) begin
        fail("wr_accept does not match the accepted writes");
      end
      if (wr_accept) n_wr_accept++;

      if (rsp_valid && rsp_ready) begin
        n_rsp++;
        if (!exp_rsp.exists(rsp_tag)) begin
          fail($sformatf("response for tag %0d with no request outstanding", rsp_tag));
        end else begin
          exp_rsp_t e;
          e = exp_rsp[rsp_tag];
          if (rsp_status != e.status[1:0] || (e.status != ST_SLVERR && rsp_data != e.data) ||
              (e.status == ST_SLVERR && rsp_data != e.data)) begin
            fail($sformatf("tag %0d: response %h status %0d, expected %h status %0d", rsp_tag, rsp_data,
                           rsp_status, e.data, e.status));
          end
          if (rsp_src != e.src || rsp_class != e.cls) begin
            fail($sformatf("tag %0d: response of requester %0d class %0d, the request was of requester %0d class %0d",
                           rsp_tag, rsp_src, rsp_class, e.src, e.cls));
          end
          exp_rsp.delete(rsp_tag);
          rsp_cycle[rsp_tag] = cyc;
          tag_busy[rsp_tag] = 0;
          tags_out--;
        end
      end

      if (rob_wr_valid) begin
        n_rob++;
        if (!exp_rob.exists(rob_wr_slot)) begin
          fail($sformatf("reorder slot %0d written with no read outstanding", rob_wr_slot));
        end else begin
          exp_rob_t e;
          e = exp_rob[rob_wr_slot];
          if (rob_wr_poison != e.poison || rob_wr_error != e.error || (!e.error && rob_wr_data != e.data)) begin
            fail($sformatf("slot %0d: read data/poison/error differ (poison %0d/%0d, error %0d/%0d)", rob_wr_slot,
                           rob_wr_poison, e.poison, rob_wr_error, e.error));
          end
          exp_rob.delete(rob_wr_slot);
          if (rob_wr_keep) begin
            rob_kept[rob_wr_slot] = rob_wr_data;
            n_kept++;
          end else begin
            rob_busy[rob_wr_slot] = 0;
            robs_out--;
          end
        end
      end
      if (rob_wr_keep && !rob_wr_valid) fail("reorder slot kept without a write");

      if (err_valid) begin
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
      end
    end
  end

  // ==========================================================================
  // Reorder slots kept for held lines
  // ==========================================================================

  // A kept slot stays busy after its line went out until the pipeline reads
  // the line back. The line returns in the second cycle after the request,
  // as the front end's RAM read and output register give it, and other
  // cycles carry noise. The noise is made from the cycle count, so that the
  // random stream of the stimulus is the same as without it.
  bit    back_d1_valid = 1'b0;
  line_t back_d1_data;

  always @(posedge clk) begin
    back_d1_valid <= 1'b0;
    rob_back_data <= back_d1_valid ? back_d1_data : {16{32'(cyc) * 32'h9e37_79b9}};
    if (rst_n && rob_back_valid) begin
      n_back++;
      if (!rob_kept.exists(rob_back_slot)) begin
        fail($sformatf("read-back of reorder slot %0d, which is not kept", rob_back_slot));
      end else begin
        back_d1_valid <= 1'b1;
        back_d1_data  <= rob_kept[rob_back_slot];
        rob_kept.delete(rob_back_slot);
        rob_busy[rob_back_slot] = 0;
        robs_out--;
      end
    end
  end

  // Read commands and error events of each line
  int rd_cmds_of[line_addr_t];
  int events_of[line_addr_t];

  always @(posedge clk) begin
    if (rst_n && sch_rd_cmd_valid) begin
      rd_cmds_of[sch_rd_cmd_addr] = (rd_cmds_of.exists(sch_rd_cmd_addr) ? rd_cmds_of[sch_rd_cmd_addr] : 0) + 1;
    end
    if (rst_n && err_valid) events_of[err_line] = (events_of.exists(err_line) ? events_of[err_line] : 0) + 1;
  end

  // ==========================================================================
  // Retained line cache
  // ==========================================================================

  // Lookups and hits at the observation point. A hit's line must be the
  // line of its entry, and a hit counts as a lookup.
  int n_lookup = 0;
  int n_hit = 0;
  int last_hit_cycle = -1;
  line_addr_t last_hit_line;
  int last_hit_id;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ret_lookup_valid) n_lookup++;
      if (ret_hit_valid) begin
        n_hit++;
        last_hit_cycle = cyc;
        last_hit_line  = ret_line;
        last_hit_id    = ret_id;
        if (!ret_lookup_valid) fail("cache hit without a lookup");
        if (!cfg_retain_enable) fail("cache hit with the cache disabled");
        if (u_dut.u_tracker.u_table.ent_line_q[ret_id] != ret_line) begin
          fail($sformatf("cache hit for entry %0d on line %h, the entry holds %h", ret_id, ret_line,
                         u_dut.u_tracker.u_table.ent_line_q[ret_id]));
        end
      end
      if (ret_lookup_valid && !cfg_retain_enable) fail("lookup counted with the cache disabled");
    end
  end

  // Cycles of every codeword into the decoder and of every context load,
  // for the stage map of a hit
  int fill_in_cycle[int];
  int load_cycle[int];
  always @(posedge clk) begin
    if (rst_n && u_dut.dec_in_valid) fill_in_cycle[u_dut.dec_in_entry] = cyc;
    for (int c = 0; c < 4; c++) begin
      if (rst_n && u_dut.trk_ld_valid[c]) load_cycle[u_dut.trk_ld_entry[7*c+:7]] = cyc;
    end
  end

  // ==========================================================================
  // Quiescence and the final memory check
  // ==========================================================================

  function automatic bit engine_idle();
    for (int e = 0; e < 128; e++) begin
      if (u_dut.u_tracker.u_table.ent_state_q[e] != 0) return 0;
    end
    return (u_dut.u_tracker.u_wr_pending.wp_busy_q == '0);
  endfunction

  task automatic drain(int limit = 50000);
    int start = cyc;
    while ((amo_q.size() || rd_q.size() || wr_q.size() || scrub_q.size() || amo_sent.size() || rd_sent.size() ||
            wr_sent.size() || scrub_sent.size() || exp_rsp.size() || exp_rob.size() ||
            !engine_idle() || u_dram.outstanding()) && (cyc - start < limit)) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (cyc - start >= limit) begin
      fail($sformatf("no quiescence after %0d cycles: %0d responses, %0d reads outstanding", limit, exp_rsp.size(),
                     exp_rob.size()));
    end
  endtask

  task automatic check_memory();
    foreach (ref_data[line]) begin
      int status;
      line_t data;
      int device;
      bit marked;
      decode(u_dram.stored(line), 1'b0, 0, status, data, device, marked);
      if (ref_poison[line]) begin
        if (status != DEC_POISON && status != DEC_UE) fail($sformatf("line %h should be poisoned in memory", line));
        if (data != ref_data[line]) fail($sformatf("line %h: poisoned data in memory differs", line));
      end else begin
        if (status != DEC_CLEAN) fail($sformatf("line %h decodes with status %0d in memory", line, status));
        if (data != ref_data[line]) fail($sformatf("line %h: data in memory differs from the reference", line));
      end
    end
  endtask

  task automatic reset_engine(int cycles = 4);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic int rand_size();
    return 2 + $urandom_range(2);
  endfunction

  function automatic opnd_t rand_opnd();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic line_t rand_line();
    line_t d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  function automatic bit [63:0] rand_strb();
    case ($urandom_range(3))
      0: return {$urandom(), $urandom()};
      1: return 64'hff << (8 * $urandom_range(7));
      2: return 64'h0;
      default: return {$urandom(), $urandom()} & {$urandom(), $urandom()};
    endcase
  endfunction

  // A vector op; the operand bytes 0 to 63 go out on operand0 to operand3
  task automatic send_vec(line_addr_t line, bit bf16, line_t opnd, output bit [9:0] tag);
    amo_req_t r;
    get_tag(tag);
    r.src      = amo_next_src;
    r.cls      = amo_next_cls;
    r.line     = line;
    r.offset   = 6'd0;
    r.op       = bf16 ? OP_VFADDBF16[3:0] : OP_VFADD32[3:0];
    r.size     = SIZE_LINE[2:0];
    r.tag      = tag;
    r.operand0 = opnd[0+:128];
    r.operand1 = opnd[128+:128];
    r.operand2 = opnd[256+:128];
    r.operand3 = opnd[384+:128];
    amo_q.push_back(r);
  endtask

  // Lane values of moderate exponent, with a few special and subnormal ones
  function automatic line_t rand_vec_line(bit bf16);
    line_t d;
    for (int i = 0; i < 32; i++) begin
      bit [15:0] h = {1'($urandom()), 8'(120 + $urandom_range(14)), 7'($urandom())};
      case ($urandom_range(40))
        0: h = 16'h7f80;
        1: h = 16'h0001 + 16'($urandom_range(126));
        2: h = 16'h8000;
        3: h = 16'h7fc1;
        default: ;
      endcase
      d[16*i+:16] = h;
    end
    if (!bf16) begin
      for (int i = 0; i < 16; i++) d[32*i+:16] = 16'($urandom());
    end
    return d;
  endfunction

  int vec_pct = 0;

  // A legal random atomic on a line, with the word picked from a few
  task automatic rand_amo(line_addr_t line, int words = 4);
    int size = rand_size();
    int op = $urandom_range(10);
    int offset;
    bit [9:0] tag;
    opnd_t o0 = rand_opnd();
    if ((vec_pct != 0) && ($urandom_range(99) < vec_pct)) begin
      bit bf16 = $urandom_range(1);
      send_vec(line, bf16, rand_vec_line(bf16), tag);
      return;
    end
    if (op == OP_FADD && size == 4) size = 3;
    offset = ((($urandom_range(words - 1)) * 16) + ($urandom_range(15) & ~((1 << size) - 1))) % 64;
    if ((op == OP_CAS) && $urandom_range(1)) begin
      touch(line);
      o0 = opnd_t'(ref_data[line] >> (8 * offset));
    end
    send_amo(line, offset, op, size, o0, rand_opnd(), tag);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  string test_name;
  int n_ops = 400;

  // Random mix over a hot and a cold set of lines
  task automatic test_random(int lines_hot, int lines_cold, int amo_w, int rd_w, int wr_w, int scrub_w);
    line_addr_t base = 33'h1_0000_0000 + $urandom_range(1000) * 1024;
    for (int i = 0; i < n_ops; i++) begin
      line_addr_t line = base + (($urandom_range(3) != 0) ? $urandom_range(lines_hot - 1) :
          lines_hot + $urandom_range(lines_cold - 1));
      int pick = $urandom_range(amo_w + rd_w + wr_w + scrub_w - 1);
      if (n_classes > 1) begin
        amo_next_cls = 2'($urandom_range(n_classes - 1));
        amo_next_src = {amo_next_cls, 6'($urandom())};
      end
      if (pick < amo_w) rand_amo(line);
      else if (pick < amo_w + rd_w) send_read(line);
      else if (pick < amo_w + rd_w + wr_w) begin
        if ($urandom_range(4) == 0) send_write(line, rand_line(), '1);
        else send_write(line, rand_line(), rand_strb());
      end else send_scrub(line);
      if ($urandom_range(3) == 0) @(posedge clk);
      while (amo_q.size() > 8 || rd_q.size() > 8 || wr_q.size() > 8) @(posedge clk);
      if (test_name == "mode_switch" && $urandom_range(60) == 0) cfg_strict <= !cfg_strict;
      if ($urandom_range(200) == 0) cfg_wb_delay <= 16'($urandom_range(100));
    end
  endtask

  // An integer atomic hitting a buffered line, measured from its handshake
  task automatic test_hit_latency();
    line_addr_t line = 33'h0_0000_4000;
    bit [9:0] tag;
    int worst = 0;
    cfg_wb_delay <= 16'd2000;
    // Line saved IDLE in a buffer
    for (int round = 0; round < 8; round++) begin
      send_amo(line + round, 0, OP_ADD, 3, 5, 0, tag);
      drain_responses();
      repeat (20) @(posedge clk);
      send_amo(line + round, 8 * (round % 8), OP_ADD, 3, 7, 0, tag);
      drain_responses();
      report_latency(tag, "IDLE line", worst);
      repeat (10) @(posedge clk);
      // Line in a context: an FP add keeps it there
      send_amo(line + round, 0, OP_FADD, 3, 64'h3ff0_0000_0000_0000, 0, tag);
      send_amo(line + round, 16, OP_ADD, 2, 1, 0, tag);
      drain_responses();
      report_latency(tag, "line in a context", worst);
      repeat (10) @(posedge clk);
    end
    $display("MEASURE hit_latency worst %0d cycles (target 4)", worst);
    if (worst > 4) fail($sformatf("hit latency %0d cycles exceeds 4", worst));
  endtask

  task automatic drain_responses();
    int start = cyc;
    while ((amo_q.size() || amo_sent.size() || exp_rsp.size()) && cyc - start < 5000) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic report_latency(bit [9:0] tag, string what, inout int worst);
    int l = rsp_cycle[tag] - amo_sent_cycle[tag];
    $display("hit latency, %s: %0d cycles", what, l);
    if (l > worst) worst = l;
  endtask

  // 64 requesters add to one word; the k-th response against the fill
  int fold_fill_cycle = -1;
  line_addr_t fold_line;
  task automatic test_fold();
    bit [9:0] tags[64];
    int worst = -100;
    fold_line = 33'h0_0002_0000;
    u_dram.rd_lat_min = 120;
    u_dram.rd_lat_max = 120;
    for (int k = 0; k < 64; k++) send_amo(fold_line, 8, OP_ADD, 3, k + 1, 0, tags[k]);
    drain_responses();
    for (int k = 0; k < 64; k++) begin
      int slack = rsp_cycle[tags[k]] - (fold_fill_cycle + (k + 1) + 7);
      if (slack > worst) worst = slack;
    end
    $display("MEASURE fold: fill at %0d, first response at %0d, last at %0d, worst k-th response %0d cycles %s d+k+7",
             fold_fill_cycle, rsp_cycle[tags[0]], rsp_cycle[tags[63]], (worst < 0) ? -worst : worst,
             (worst <= 0) ? "within" : "past");
    if (worst > 0) fail("folded responses miss d+k+7");
  endtask

  always @(posedge clk) begin
    if (sch_rd_data_valid && u_dut.u_tracker.u_table.ent_line_q[sch_rd_data_id] == fold_line) fold_fill_cycle = cyc;
  end

  // Dependent FP adds to one word, then independent ones
  task automatic test_fadd_chain();
    line_addr_t line = 33'h0_0003_0000;
    bit [9:0] tags[16];
    int gap_worst = 0;
    int first;
    send_amo(line, 0, OP_SWAP, 3, 0, 0, tags[0]);
    drain_responses();
    cfg_wb_delay <= 16'd2000;
    for (int k = 0; k < 16; k++) send_amo(line, 0, OP_FADD, 3, 64'h3ff0_0000_0000_0000 + k, 0, tags[k]);
    drain_responses();
    for (int k = 1; k < 16; k++) begin
      int g = rsp_cycle[tags[k]] - rsp_cycle[tags[k-1]];
      if (g > gap_worst) gap_worst = g;
    end
    $display("MEASURE fadd_chain dependent: one every %0d cycles at worst (target 3)", gap_worst);
    if (gap_worst > 3) fail("dependent FP adds slower than one every 3 cycles");
    // Independent words, from known values
    for (int k = 0; k < 8; k++) send_amo(line, 8 * k, OP_SWAP, 3, 0, 0, tags[k]);
    drain_responses();
    for (int k = 0; k < 16; k++) send_amo(line, 8 * (k % 8), OP_FADD, 2 + (k % 2), 32'h3f80_0000, 0, tags[k]);
    drain_responses();
    gap_worst = 0;
    for (int k = 1; k < 8; k++) begin
      int g = rsp_cycle[tags[k]] - rsp_cycle[tags[k-1]];
      if (g > gap_worst) gap_worst = g;
    end
    $display("MEASURE fadd_chain independent: %0d cycles between responses at worst", gap_worst);
    if (gap_worst > 1) fail("independent FP adds do not issue every cycle");
  endtask

  // Buffer hold, allocation to release
  int hold_from[64];
  int hold_sum = 0;
  int hold_max = 0;
  int hold_n = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 64; b++) begin
        if (u_dut.u_tracker.u_buf_ctrl.bc_rel_all[b]) begin
          int h;
          h = cyc - hold_from[b];
          hold_sum += h;
          hold_n++;
          if (h > hold_max) hold_max = h;
        end
        if (u_dut.u_tracker.tk_alloc_mask[b]) hold_from[b] = cyc;
      end
    end
  end

  // Cycle of every write command, for the RMW rate
  int wr_cmd_cycle[$];
  always @(posedge clk) begin
    if (rst_n && sch_wr_cmd_valid) wr_cmd_cycle.push_back(cyc);
  end

  // Read-modify-write rate with a 120-cycle read. Every line is queued at
  // once, so the sources stay full and the pipeline runs at its own pace.
  // The rate is the number of write commands per cycle between the tenth
  // and the ninetieth percentile of the writes, which leaves out the start
  // and the drain.
  task automatic test_rmw_rate(bit use_writes, bit with_reads = 0);
    int lines = n_ops;
    int start;
    int first;
    int last;
    int wlat;
    real rate;
    bit [9:0] tag;
    u_dram.rd_lat_min = 120;
    u_dram.rd_lat_max = 120;
    u_dram.wr_lat_min = 40;
    u_dram.wr_lat_max = 40;
    if ($value$plusargs("wlat=%d", wlat)) begin
      u_dram.wr_lat_min = wlat;
      u_dram.wr_lat_max = wlat;
    end
    u_dram.rd_credits = 200;
    u_dram.wr_credits = 32;
    void'($value$plusargs("wr_credits=%d", u_dram.wr_credits));
    reset_engine();
    repeat (220) @(posedge clk);
    start = cyc;
    hold_sum = 0;
    hold_max = 0;
    hold_n = 0;
    wr_cmd_cycle.delete();
    line_alloc_cycle.delete();
    line_hold.delete();
    line_capture.delete();
    for (int i = 0; i < lines; i++) begin
      line_addr_t line = 33'h0_0100_0000 + i;
      if (use_writes) send_write(line, rand_line(), 64'h0000_0000_ffff_0000);
      else send_amo(line, 0, OP_ADD, 3, i, 0, tag);
      if (with_reads) send_read(33'h0_0200_0000 + i);
    end
    while ((amo_q.size() || wr_q.size() || rd_q.size() || wr_cmd_cycle.size() < lines) && cyc - start < 40 * lines)
      @(posedge clk);
    if (wr_cmd_cycle.size() < lines) begin
      fail($sformatf("%0d of %0d RMW lines written back", wr_cmd_cycle.size(), lines));
      return;
    end
    first = lines / 10;
    last  = lines * 9 / 10;
    rate  = real'(last - first) / real'(wr_cmd_cycle[last] - wr_cmd_cycle[first]);
    $display("MEASURE rmw_rate %s%s: writes %0d to %0d in cycles %0d to %0d, %0.3f lines per cycle (target 0.5)",
             use_writes ? "partial writes" : "atomics", with_reads ? " with a read per line" : "", first, last,
             wr_cmd_cycle[first] - start, wr_cmd_cycle[last] - start, rate);
    $display("MEASURE rmw_rate buffer hold: mean %0.1f cycles, longest %0d, over %0d buffers", real'(hold_sum) /
             real'((hold_n == 0) ? 1 : hold_n), hold_max, hold_n);
    report_line_hold("rmw_rate", wr_cmd_cycle[first], wr_cmd_cycle[last], 1'b0);
    if (rate < 0.5) fail("RMW rate below 0.5 lines per cycle");
  endtask

  // ==========================================================================
  // Vector reduce ops
  // ==========================================================================

  // A vector op hitting a buffered line, and one behind an FP add in flight.
  // The pipeline target is the 9 cycles at the ports less the port register
  // and the response return, as for the integer hit.
  task automatic test_vec_latency();
    line_addr_t line = 33'h0_0004_4000;
    bit [9:0] tag;
    int worst = 0;
    cfg_wb_delay <= 16'd2000;
    for (int round = 0; round < 8; round++) begin
      send_amo(line + round, 0, OP_ADD, 3, 5, 0, tag);
      drain_responses();
      repeat (20) @(posedge clk);
      send_vec(line + round, round % 2, rand_vec_line(round % 2), tag);
      drain_responses();
      report_latency(tag, "vector op, IDLE line", worst);
      repeat (10) @(posedge clk);
      send_amo(line + round, 8, OP_FADD, 3, 64'h3ff0_0000_0000_0000, 0, tag);
      send_vec(line + round, round % 2, rand_vec_line(round % 2), tag);
      drain_responses();
      repeat (10) @(posedge clk);
    end
    // Poisoned lines: answered by the UE mode, line unchanged
    for (int i = 0; i < 4; i++) begin
      u_dram.make_poisoned(line + 16 + i);
      cfg_ue_error <= (i >= 2);
      @(posedge clk);
      send_vec(line + 16 + i, i % 2, rand_vec_line(i % 2), tag);
      send_vec(line + 16 + i, i % 2, rand_vec_line(i % 2), tag);
      drain_responses();
    end
    cfg_ue_error <= 1'b0;
    $display("MEASURE vec_latency worst %0d cycles (target 7)", worst);
    if (worst > 7) fail($sformatf("vector hit latency %0d cycles exceeds 7", worst));
  endtask

  // 64 vector ops to one filling line, one every 3 cycles from the fill
  task automatic test_vec_fold();
    bit [9:0] tags[64];
    int worst = -100;
    int gap = 0;
    fold_line = 33'h0_0002_4000;
    u_dram.rd_lat_min = 120;
    u_dram.rd_lat_max = 120;
    for (int k = 0; k < 64; k++) send_vec(fold_line, k % 3 == 0, rand_vec_line(k % 3 == 0), tags[k]);
    drain_responses();
    for (int k = 0; k < 64; k++) begin
      int slack = rsp_cycle[tags[k]] - (fold_fill_cycle + 3 * (k + 1) + 7);
      if (slack > worst) worst = slack;
      if (k > 0 && rsp_cycle[tags[k]] - rsp_cycle[tags[k-1]] > gap) gap = rsp_cycle[tags[k]] - rsp_cycle[tags[k-1]];
    end
    $display("MEASURE vec_fold: fill at %0d, first response at %0d, last at %0d, worst k-th response %0d cycles %s d+3k+7",
             fold_fill_cycle, rsp_cycle[tags[0]], rsp_cycle[tags[63]], (worst < 0) ? -worst : worst,
             (worst <= 0) ? "within" : "past");
    $display("MEASURE vec_fold: dependent vector ops one every %0d cycles at worst (target 3)", gap);
    if (worst > 0) fail("folded vector responses miss d+3k+7");
    if (gap > 3) fail("dependent vector ops slower than one every 3 cycles");
  endtask

  // Vector ops queued on four lines in the four contexts retire one per cycle
  task automatic test_vec_contexts();
    line_addr_t line = 33'h0_0005_4000;
    bit [9:0] tags[128];
    int first;
    int last;
    cfg_wb_delay <= 16'd2000;
    for (int i = 0; i < 4; i++) send_amo(line + i, 0, OP_ADD, 3, 1, 0, tags[0]);
    drain_responses();
    for (int k = 0; k < 128; k++) send_vec(line + (k % 4), k % 2, rand_vec_line(k % 2), tags[k]);
    drain_responses();
    first = rsp_cycle[tags[16]];
    last  = rsp_cycle[tags[111]];
    $display("MEASURE vec_contexts: 96 vector ops retired in %0d cycles (target 96)", last - first + 1);
    if (last - first + 1 > 100) fail("vector ops of four contexts retire slower than one per cycle");
  endtask

  // Peak of the store entries held by vector ops
  int vec_held_max = 0;
  always @(posedge clk) begin
    if (rst_n && int'(u_dut.u_tracker.u_vec_count.vc_count_q) > vec_held_max) vec_held_max = int'(u_dut.u_tracker.u_vec_count.vc_count_q);
  end

  // Line hold, buffer allocation to encoder capture, of each line of the
  // RMW runs, with the capture cycle for the steady-state window
  int line_alloc_cycle[line_addr_t];
  int line_hold[$];
  int line_capture[$];
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_tracker.tk_alloc_buf) line_alloc_cycle[u_dut.u_tracker.req_line] = cyc;
      for (int c = 0; c < 4; c++) begin
        if (u_dut.trk_enc_take[c]) begin
          line_addr_t l = u_dut.u_seq.ctx_line[c*33+:33];
          if (line_alloc_cycle.exists(l)) begin
            line_hold.push_back(cyc - line_alloc_cycle[l]);
            line_capture.push_back(cyc);
            line_alloc_cycle.delete(l);
          end
        end
      end
    end
  end

  // Line holds of the lines captured between two cycles
  task automatic report_line_hold(string name, int from_cycle, int to_cycle, bit check);
    int n = 0;
    int over = 0;
    int least = 1 << 30;
    int most = 0;
    int typical[int];
    int mode = 0;
    foreach (line_hold[i]) begin
      if (line_capture[i] >= from_cycle && line_capture[i] <= to_cycle) begin
        n++;
        if (line_hold[i] > 128) over++;
        if (line_hold[i] < least) least = line_hold[i];
        if (line_hold[i] > most) most = line_hold[i];
        typical[line_hold[i]]++;
      end
    end
    foreach (typical[h]) if (!typical.exists(mode) || typical[h] > typical[mode]) mode = h;
    $display("MEASURE %s line hold, allocation to encoder capture, %0d lines of the steady state: %0d to %0d cycles, %0d lines at %0d, %0d over 128 (target 128)",
             name, n, least, most, typical[mode], mode, over);
    if (check && (n == 0 || over != 0)) fail("line held over 128 cycles from allocation to encoder capture");
  endtask

  // One vector op per line, R = W = 120: the RMW rate and the buffer hold
  task automatic test_vec_rmw();
    int lines = n_ops;
    int start;
    int first;
    int last;
    real rate;
    bit [9:0] tag;
    u_dram.rd_lat_min = 120;
    u_dram.rd_lat_max = 120;
    u_dram.wr_lat_min = 120;
    u_dram.wr_lat_max = 120;
    u_dram.rd_credits = 200;
    u_dram.wr_credits = 96;
    reset_engine();
    repeat (220) @(posedge clk);
    start = cyc;
    hold_sum = 0;
    hold_max = 0;
    hold_n = 0;
    vec_held_max = 0;
    wr_cmd_cycle.delete();
    line_alloc_cycle.delete();
    line_hold.delete();
    line_capture.delete();
    for (int i = 0; i < lines; i++) send_vec(33'h0_0110_0000 + i, i % 2, rand_vec_line(i % 2), tag);
    while ((amo_q.size() || wr_cmd_cycle.size() < lines) && cyc - start < 40 * lines) @(posedge clk);
    if (wr_cmd_cycle.size() < lines) begin
      fail($sformatf("%0d of %0d vector lines written back", wr_cmd_cycle.size(), lines));
      return;
    end
    first = lines / 10;
    last  = lines * 9 / 10;
    rate  = real'(last - first) / real'(wr_cmd_cycle[last] - wr_cmd_cycle[first]);
    $display("MEASURE vec_rmw: %0.3f lines per cycle (target 0.5), buffer hold mean %0.1f longest %0d, peak %0d store entries held by vector ops",
             rate, real'(hold_sum) / real'((hold_n == 0) ? 1 : hold_n), hold_max, vec_held_max);
    if (rate < 0.5) fail("vector RMW rate below 0.5 lines per cycle");
    report_line_hold("vec_rmw", wr_cmd_cycle[first], wr_cmd_cycle[last], $test$plusargs("check_hold"));
  endtask

  // Vector ops on a hot filling line reach the store limit; partial writes
  // to other lines are still accepted at once
  task automatic test_vec_limit();
    line_addr_t hot = 33'h0_0006_4000;
    bit [9:0] tag;
    int t0;
    int waited = 0;
    u_dram.rd_lat_min = 600;
    u_dram.rd_lat_max = 600;
    for (int k = 0; k < 110; k++) send_vec(hot, k % 2, rand_vec_line(k % 2), tag);
    t0 = cyc;
    while (u_dut.u_tracker.u_vec_count.vc_count_q != 7'd96 && cyc - t0 < 400) @(posedge clk);
    if (u_dut.u_tracker.u_vec_count.vc_count_q != 7'd96) fail("vector ops never reached the store limit");
    repeat (20) @(posedge clk);
    for (int i = 0; i < 24; i++) send_write(33'h0_0007_4000 + i, rand_line(), 64'h00ff_0000_0000_ff00);
    t0 = cyc;
    while (wr_q.size() != 0 && cyc - t0 < 200) begin
      @(posedge clk);
      if (u_dut.u_tracker.u_vec_count.vc_count_q != 7'd96) waited = 1;
    end
    $display("MEASURE vec_limit: %0d store entries held by vector ops, 24 partial writes accepted in %0d cycles%s",
             vec_held_max, cyc - t0, waited ? ", a vector op retired meanwhile" : "");
    if (wr_q.size() != 0 || waited) fail("partial writes waited for a vector op to retire");
  endtask

  // A dirty IDLE line's write-back, with ops at every offset around it
  task automatic test_wb_race();
    bit [9:0] tag;
    cfg_wb_delay <= 16'd6;
    for (int off = 0; off < 24; off++) begin
      line_addr_t line = 33'h0_0004_0000 + off;
      send_amo(line, 0, OP_ADD, 3, 1, 0, tag);
      drain_responses();
      u_dram.hold_wr_credits = 1;
      repeat (off) @(posedge clk);
      send_amo(line, 0, OP_ADD, 3, 100, 0, tag);
      send_read(line);
      repeat (30) @(posedge clk);
      u_dram.hold_wr_credits = 0;
      drain();
    end
  endtask

  // Requests to a line at every offset around the completion of its
  // write-back, which the line waits out in the write-pending table
  int wp_done_races = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_tracker.req_valid && u_dut.u_tracker.tk_wp && u_dut.u_tracker.done_valid &&
        (u_dut.u_tracker.done_id == u_dut.u_tracker.wp_hit_slot)) begin
      wp_done_races++;
    end
  end

  task automatic test_wp_race();
    bit [9:0] tag;
    u_dram.rd_lat_min = 30;
    u_dram.rd_lat_max = 30;
    cfg_wb_delay <= 16'd0;
    for (int off = 0; off < 96; off++) begin
      line_addr_t line = 33'h0_0011_0000 + off;
      u_dram.wr_lat_min = 30 + off % 2;
      u_dram.wr_lat_max = 30 + off % 2;
      send_amo(line, 0, OP_ADD, 3, 1, 0, tag);
      repeat (30 + off / 2) @(posedge clk);
      send_write(line, rand_line(), 64'h0000_ff00_0000_0f00);
      send_amo(line, 8, OP_ADD, 3, 2, 0, tag);
      send_read(line);
      if (off % 3 == 0) send_write(line, rand_line(), '1);
      send_amo(line, 0, OP_ADD, 3, 3, 0, tag);
      drain();
    end
    $display("MEASURE wp_race: %0d requests met the completion of their line's write", wp_done_races);
    if (wp_done_races == 0) fail("no request met the write completion of its line");
    cfg_wb_delay <= 16'd64;
  endtask

  // The last op of a clean line races an atomic at every offset around its
  // release
  task automatic test_release_race();
    bit [9:0] tag;
    u_dram.rd_lat_min = 40;
    u_dram.rd_lat_max = 40;
    for (int off = 30; off < 60; off++) begin
      line_addr_t line = 33'h0_0005_0000 + off;
      touch(line);
      // A failing CAS leaves the line clean
      send_amo(line, 0, OP_CAS, 3, ~ref_data[line][63:0], 0, tag);
      repeat (off) @(posedge clk);
      send_amo(line, 8, OP_ADD, 3, 3, 0, tag);
      drain();
    end
    // A failing CAS alone is never written back
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = 33'h0_0005_1000 + i;
      touch(line);
      send_amo(line, 16 * i, OP_CAS, 2 + (i % 3), ~ref_data[line][127:0], 0, tag);
    end
    drain();
    for (int i = 0; i < 4; i++) begin
      if (u_dram.wr_seen.exists(33'h0_0005_1000 + i)) fail("failed CAS wrote its line back");
    end
  endtask

  // Two partial writes that cover a poisoned line, the fill before, between
  // and after them; then a full write merged ahead of an uncorrectable fill
  task automatic test_poison_timing();
    bit [9:0] tag;
    u_dram.rd_lat_min = 60;
    u_dram.rd_lat_max = 60;
    for (int t = 0; t < 3; t++) begin
      line_addr_t line = 33'h0_0006_0000 + t;
      u_dram.make_bad(line, 1, 6);
      send_write(line, rand_line(), 64'h0000_0000_ffff_ffff);
      if (t == 1) repeat (80) @(posedge clk);
      send_write(line, rand_line(), 64'hffff_ffff_0000_0000);
      if (t == 2) repeat (80) @(posedge clk);
      send_read(line);
      drain();
    end
    // The third time every context is busy with an FP chain when the fill
    // lands, so the fill goes to the buffer
    cfg_wb_delay <= 16'd3000;
    for (int h = 0; h < 4; h++) send_amo(33'h0_0006_0100 + h, 0, OP_SWAP, 3, 0, 0, tag);
    drain_responses();
    for (int t = 0; t < 3; t++) begin
      line_addr_t line = 33'h0_0006_0010 + t;
      u_dram.make_bad(line, 2, 9);
      send_write(line, rand_line(), 64'h0000_0000_0000_00ff);
      send_write(line, rand_line(), '1);
      if (t == 1) send_write(line, rand_line(), 64'hff00);
      if (t == 2) begin
        repeat (20) @(posedge clk);
        for (int k = 0; k < 40; k++) begin
          for (int h = 0; h < 4; h++) send_amo(33'h0_0006_0100 + h, 0, OP_FADD, 3, 64'h3ff0_0000_0000_0000, 0, tag);
        end
      end
      send_read(line);
      drain_responses();
    end
    cfg_wb_delay <= 16'd64;
    drain();
  endtask

  // Strict mode after a dirty IDLE line, and with corrected fills
  task automatic test_strict_dirty();
    bit [9:0] tag;
    line_addr_t line = 33'h0_0007_0000;
    cfg_wb_delay <= 16'd3000;
    send_amo(line, 0, OP_ADD, 3, 9, 0, tag);
    drain_responses();
    repeat (20) @(posedge clk);
    cfg_strict <= 1;
    send_read(line);
    send_amo(line, 8, OP_OR, 3, 6, 0, tag);
    send_read(line);
    drain();
    // Strict partial write then read, and a corrected fill then read
    send_write(line + 1, rand_line(), 64'h00ff);
    send_read(line + 1);
    u_dram.ce_pct = 100;
    send_read(line + 2);
    send_read(line + 2);
    drain();
    u_dram.ce_pct = 0;
    if (!u_dram.wr_seen.exists(line + 2)) fail("corrected fill in strict mode was not written back");
  endtask

  // Queued writes fill the store while atomics to resident lines go on
  task automatic test_store_full();
    bit [9:0] tag;
    int rsp_before;
    cfg_wb_delay <= 16'd5000;
    for (int i = 0; i < 4; i++) send_amo(33'h0_0009_0000 + i, 0, OP_ADD, 3, 1, 0, tag);
    drain_responses();
    u_dram.rd_lat_min = 500;
    u_dram.rd_lat_max = 500;
    for (int i = 0; i < 160; i++) begin
      line_addr_t line = 33'h0_0008_0000 + (i % 20);
      if (i < 20) send_read(line);
      send_write(line, rand_line(), 64'h0f << (i % 8));
    end
    repeat (220) @(posedge clk);
    if (u_dut.u_pool.store_valid) fail("write store not full as the test intends");
    rsp_before = n_rsp;
    for (int i = 0; i < 40; i++) begin
      send_amo(33'h0_0009_0000 + i % 4, 0, OP_ADD, 3, 1, 0, tag);
    end
    repeat (100) @(posedge clk);
    $display("MEASURE store_full: %0d of 40 atomics answered within 100 cycles with the store full", n_rsp - rsp_before);
    if (n_rsp - rsp_before < 40) fail("atomics stalled behind a full write store");
    cfg_wb_delay <= 16'd64;
    drain();
  endtask

  // Entries, buffers and pool slots run out
  task automatic test_full_resources();
    bit [9:0] tag;
    u_dram.rd_lat_min = 300;
    u_dram.rd_lat_max = 500;
    for (int i = 0; i < 600; i++) begin
      line_addr_t line = 33'h0_000a_0000 + (i % 150);
      case (i % 4)
        0: send_amo(line, 16 * (i % 4), OP_ADD, 3, i, 0, tag);
        1: send_read(line);
        2: send_write(line, rand_line(), rand_strb());
        default: send_amo(line, 8, OP_XOR, 2, i, 0, tag);
      endcase
    end
    drain(100000);
  endtask

  // Scrubs, corrected fills, demand scrub of lone reads, queued atomics
  task automatic test_scrub();
    bit [9:0] tag;
    line_addr_t line = 33'h0_000b_0000;
    u_dram.rd_lat_min = 100;
    u_dram.rd_lat_max = 100;
    for (int k = 0; k < 40; k++) send_amo(line, 0, OP_ADD, 3, 1, 0, tag);
    send_scrub(line);
    for (int k = 0; k < 40; k++) send_amo(line, 8, OP_ADD, 3, 1, 0, tag);
    drain();
    // Lone read with a corrected fill, demand scrub on
    u_dram.ce_pct = 100;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 40;
    for (int i = 1; i < 12; i++) send_read(line + i);
    for (int i = 12; i < 20; i++) send_scrub(line + i);
    drain();
    u_dram.ce_pct = 0;
    for (int i = 1; i < 20; i++) begin
      if (!u_dram.wr_seen.exists(line + i)) fail($sformatf("corrected line %h not written back", line + i));
    end
    // Patrol scrub with demand scrub off, and a clean line
    cfg_demand_scrub <= 0;
    u_dram.ce_pct = 100;
    send_read(line + 30);
    send_scrub(line + 31);
    drain();
    u_dram.ce_pct = 0;
    send_scrub(line + 32);
    drain();
    if (u_dram.wr_seen.exists(line + 30)) fail("corrected lone read written back with demand scrub off");
    if (!u_dram.wr_seen.exists(line + 31)) fail("patrol scrub of a corrected line did not write it back");
    if (u_dram.wr_seen.exists(line + 32)) fail("patrol scrub of a clean line wrote it back");
    cfg_demand_scrub <= 1;
  endtask

  // Poisoned and uncorrectable lines in both UE modes, with a marked device
  task automatic test_errors();
    for (int i = 0; i < 24; i++) begin
      line_addr_t line = 33'h0_000c_0000 + i;
      if (i % 3 == 0) u_dram.make_bad(line, i % 10, (i + 3) % 10);
      if (i % 3 == 1) u_dram.make_poisoned(line);
    end
    u_dram.ce_pct = 20;
    n_ops = 600;
    test_random(8, 16, 5, 3, 3, 1);
    drain();
    cfg_ue_error <= 1;
    test_random(8, 16, 5, 3, 3, 1);
    drain();
    cfg_ue_error <= 0;
    cfg_mark_valid <= 1;
    cfg_mark_device <= 4'd3;
    u_dram.mark_pct = 30;
    u_dram.ce_pct = 0;
    test_random(8, 16, 5, 3, 3, 1);
    drain();
  endtask

  // Entries, the pool and contexts run out; a hot context yields
  task automatic test_exhaust();
    bit [9:0] tag;
    // Lone reads to more lines than there are entries
    u_dram.rd_lat_min = 300;
    u_dram.rd_lat_max = 300;
    for (int i = 0; i < 200; i++) begin
      send_read(33'h0_000e_0000 + i);
      send_amo(33'h0_000e_1000 + i, 0, OP_ADD, 3, i, 0, tag);
    end
    drain();
    // More queued atomics than pool slots
    u_dram.rd_lat_min = 1500;
    u_dram.rd_lat_max = 1500;
    for (int i = 0; i < 700; i++) send_amo(33'h0_000f_0000 + (i % 6), 8 * (i % 8), OP_ADD, 3, i, 0, tag);
    drain();
    // Five lines with long queues and four contexts
    u_dram.rd_lat_min = 200;
    u_dram.rd_lat_max = 200;
    for (int i = 0; i < 500; i++) send_amo(33'h0_0010_0000 + (i % 5), 8 * (i % 8), OP_XOR, 3, i, 0, tag);
    drain();
  endtask

  // A lone read corrected with demand scrub while every context and every
  // buffer is held by dirty lines that cannot leave, because the scheduler
  // grants no write credit. Its line waits in its reorder slot and is
  // written back, corrected, once the credits come, after one read command
  // and one error event.
  task automatic test_held();
    line_addr_t line = 33'h0_0015_0000;
    line_addr_t busy = 33'h0_0015_1000;
    bit [9:0] tag;
    int start;
    int kept_before;
    int back_before;
    cfg_wb_delay <= 16'd3000;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 40;
    u_dram.hold_wr_credits = 1;
    reset_engine();
    repeat (20) @(posedge clk);
    if (u_dut.u_sched_if.sif_wr_credit_q != 0) fail("write credits granted although the test withholds them");

    // Dirty lines until every context and every buffer is held
    for (int i = 0; i < 96; i++) send_amo(busy + i, 0, OP_ADD, 3, i + 1, 0, tag);
    start = cyc;
    while (!(u_dut.u_tracker.tk_bank_has == 2'b00 && u_dut.u_tracker.tk_ctx_free == 4'b0000 &&
             u_dram.rd_pend.size() == 0) && cyc - start < 20000) begin
      @(posedge clk);
    end
    if (cyc - start >= 20000) begin
      fail("contexts and buffers not all held with the write credits withheld");
      return;
    end
    repeat (20) @(posedge clk);

    // The lone read, corrected on its one DRAM read
    kept_before = n_kept;
    back_before = n_back;
    u_dram.ce_pct = 100;
    send_read(line);
    start = cyc;
    while (!(rd_cmds_of.exists(line) && u_dram.rd_pend.size() == 0) && cyc - start < 2000) @(posedge clk);
    u_dram.ce_pct = 0;
    while (exp_rob.size() != 0 && cyc - start < 2000) @(posedge clk);
    repeat (200) @(posedge clk);
    if (n_kept != kept_before + 1) fail($sformatf("%0d reorder slots kept, 1 expected", n_kept - kept_before));
    if (n_back != back_before) fail("line read back while no buffer is free");
    if (u_dram.wr_seen.exists(line)) fail("held line written before the write credits came");

    // Write credits back: the line is read back from its slot once and
    // written back with its corrected data
    u_dram.hold_wr_credits = 0;
    drain();
    if (n_back != back_before + 1) begin
      fail($sformatf("%0d read-backs of the held line, 1 expected", n_back - back_before));
    end
    if (!rd_cmds_of.exists(line) || rd_cmds_of[line] != 1) begin
      fail($sformatf("%0d read commands for the held line, 1 expected",
                     rd_cmds_of.exists(line) ? rd_cmds_of[line] : 0));
    end
    if (!events_of.exists(line) || events_of[line] != 1) begin
      fail($sformatf("%0d error events for the held line, 1 expected", events_of.exists(line) ? events_of[line] : 0));
    end
    if (!u_dram.wr_seen.exists(line) || u_dram.wr_seen[line] != 1) begin
      fail($sformatf("held line written back %0d times, once expected",
                     u_dram.wr_seen.exists(line) ? u_dram.wr_seen[line] : 0));
    end
    begin
      int status;
      line_t data;
      int device;
      bit marked;
      decode(u_dram.stored(line), 1'b0, 0, status, data, device, marked);
      if (status != DEC_CLEAN || data != ref_data[line]) fail("held line written back without its corrected data");
    end
    $display("MEASURE held: %0d kept, %0d read back, %0d read commands and %0d events for the line",
             n_kept - kept_before, n_back - back_before, rd_cmds_of[line], events_of.exists(line) ? events_of[line] : 0);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after
  task automatic test_reset_mid();
    for (int round = 0; round < 3; round++) begin
      fork
        test_random(6, 30, 5, 3, 3, 1);
      join_none
      repeat (300 + $urandom_range(300)) @(posedge clk);
      disable fork;
      #1 rst_n = 1'b0;
      @(posedge clk);
      amo_q.delete();
      rd_q.delete();
      wr_q.delete();
      scrub_q.delete();
      amo_sent.delete();
      rd_sent.delete();
      wr_sent.delete();
      scrub_sent.delete();
      exp_rsp.delete();
      exp_rob.delete();
      rob_kept.delete();
      ref_data.delete();
      ref_poison.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
      foreach (rob_busy[i]) rob_busy[i] = 0;
      tags_out = 0;
      robs_out = 0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      begin
        bit [9:0] tag;
        send_amo(33'h0_000d_0000, 0, OP_ADD, 3, 1, 0, tag);
        send_read(33'h0_000d_0001);
      end
      @(posedge clk);
      @(posedge clk);
      if (!(acc_valid || n_acc > 0)) fail("nothing accepted after reset");
      drain();
    end
  endtask

  // An atomic that misses the tracker and whose line the cache holds, from
  // its acceptance to rsp_valid. The line is made hot by two ops in one turn
  // and leaves either clean, by a retain write, or dirty, by a write-back
  // that the test lets complete.
  task automatic test_retain_latency();
    line_addr_t line = 33'h0_0012_0000;
    bit [9:0] tag;
    int worst = 0;
    int hits_before;
    cfg_retain_enable  <= 1'b1;
    cfg_retain_min_ops <= 8'd2;
    cfg_wb_delay       <= 16'd0;
    u_dram.rd_lat_min = 40;
    u_dram.rd_lat_max = 40;
    repeat (4) @(posedge clk);
    for (int round = 0; round < 16; round++) begin
      line_addr_t l = line + round;
      int entry;
      int acc;
      int lat;
      touch(l);
      if (round % 2 == 0) begin
        // Two failing CAS ops leave the line clean
        send_amo(l, 0, OP_CAS, 3, ~ref_data[l][63:0], 0, tag);
        send_amo(l, 8, OP_CAS, 3, ~ref_data[l][127:64], 0, tag);
      end else begin
        send_amo(l, 0, OP_ADD, 3, round, 0, tag);
        send_amo(l, 8, OP_ADD, 3, round, 0, tag);
      end
      drain();
      repeat (10) @(posedge clk);
      hits_before = n_hit;
      send_amo(l, 16, OP_ADD, 3, 1, 0, tag);
      drain_responses();
      if (n_hit != hits_before + 1 || last_hit_line != l) begin
        fail($sformatf("round %0d: the atomic on line %h was not served by the cache", round, l));
        continue;
      end
      acc = amo_acc_cycle[tag];
      lat = rsp_cycle[tag] - acc;
      $display("retain latency, %s line: accept %0d, lookup %0d, decoder %0d, load %0d, rsp_valid %0d: %0d cycles",
               (round % 2 == 0) ? "clean" : "written back", acc, last_hit_cycle, fill_in_cycle[last_hit_id],
               load_cycle[last_hit_id], rsp_cycle[tag], lat);
      if (lat > worst) worst = lat;
    end
    // amo_rsp_valid follows rsp_valid by one cycle at the top level
    $display("MEASURE retain_latency worst %0d cycles from acceptance to rsp_valid, %0d to amo_rsp_valid (target 16)",
             worst, worst + 1);
    if (worst + 1 > 16) fail($sformatf("cache hit latency %0d cycles exceeds 16", worst + 1));
    cfg_wb_delay <= 16'd64;
  endtask

  // Residencies that must not be retained. With MIN_OPS of 2, a turn of one
  // op is cold and a turn of two is hot. With MIN_OPS of 0, the turn that
  // writes back a lone read's correction issued nothing and is cold. Every
  // line is then touched by one atomic, which must miss the cache unless
  // its earlier residency was hot.
  task automatic expect_retained(line_addr_t line, bit retained, string what);
    bit [9:0] tag;
    int hits_before;
    repeat (10) @(posedge clk);
    hits_before = n_hit;
    send_amo(line, 32, OP_ADD, 3, 1, 0, tag);
    drain_responses();
    drain();
    if (retained && n_hit != hits_before + 1) fail($sformatf("line %h, %s: not served by the cache", line, what));
    if (!retained && n_hit != hits_before) fail($sformatf("line %h, %s: served by the cache", line, what));
  endtask

  task automatic test_retain_min_ops();
    line_addr_t line = 33'h0_0016_0000;
    bit [9:0] tag;
    int writes_before;
    cfg_retain_enable  <= 1'b1;
    cfg_retain_min_ops <= 8'd2;
    cfg_wb_delay       <= 16'd0;
    u_dram.rd_lat_min = 40;
    u_dram.rd_lat_max = 40;
    repeat (4) @(posedge clk);

    // One op, then two ops, in one turn each
    for (int round = 0; round < 8; round++) begin
      line_addr_t l = line + round;
      touch(l);
      if (round % 2 == 0) begin
        send_amo(l, 0, OP_ADD, 3, round + 1, 0, tag);
      end else begin
        send_amo(l, 0, OP_ADD, 3, round + 1, 0, tag);
        send_amo(l, 8, OP_ADD, 3, round + 1, 0, tag);
      end
      drain_responses();
      drain();
      expect_retained(l, round % 2 == 1, (round % 2 == 0) ? "one op with MIN_OPS 2" : "two ops with MIN_OPS 2");
    end

    // A lone read whose fill is corrected, with demand scrub on
    cfg_retain_min_ops <= 8'd0;
    cfg_demand_scrub   <= 1'b1;
    for (int round = 0; round < 4; round++) begin
      line_addr_t l = line + 16 + round;
      touch(l);
      writes_before = u_dram.writes;
      u_dram.ce_pct = 100;
      send_read(l);
      drain();
      u_dram.ce_pct = 0;
      if (u_dram.writes == writes_before) fail($sformatf("line %h: corrected lone read not written back", l));
      expect_retained(l, 1'b0, "lone read correction with MIN_OPS 0");
    end
    cfg_retain_min_ops <= 8'd2;
    cfg_wb_delay <= 16'd64;
  endtask

  // Patrol reads of retained lines whose DRAM copies became uncorrectable.
  // The model keeps each line's data, which the repair must give to the
  // ops queued behind the scrub, to later reads and to DRAM. The ops are
  // sent once the scrub is accepted, so that the scrub's read is the first.
  int n_repair = 0;

  always @(posedge clk) begin
    if (rst_n && ret_repair_valid) begin
      n_repair++;
      if (!err_valid || err_status != DEC_UE || !err_patrol) fail("repair without an uncorrectable patrol event");
    end
  end

  task automatic wait_scrubs();
    while (scrub_q.size() || scrub_sent.size()) @(posedge clk);
  endtask

  task automatic test_patrol_repair();
    line_addr_t line = 33'h0_0014_0000;
    line_addr_t cold = 33'h0_0014_1000;
    bit [9:0] tag;
    int hits;
    int writes[8];
    cfg_retain_enable  <= 1'b1;
    cfg_retain_min_ops <= 8'd1;
    cfg_wb_delay       <= 16'd0;
    u_dram.rd_lat_min = 40;
    u_dram.rd_lat_max = 60;
    repeat (4) @(posedge clk);

    // Hot lines written back, so that the cache holds them. Line 7 is
    // poisoned first and written back poisoned in a hot turn by a partial
    // write beside an atomic that is not performed.
    u_dram.make_poisoned(line + 7);
    for (int i = 0; i < 7; i++) send_amo(line + i, 0, OP_ADD, 3, i + 1, 0, tag);
    send_amo(line + 7, 0, OP_ADD, 3, 1, 0, tag);
    send_write(line + 7, {16{32'h5a5a_0000}}, 64'h0000_0000_0000_ff00);
    drain();
    foreach (writes[i]) writes[i] = u_dram.wr_seen.exists(line + i) ? u_dram.wr_seen[line+i] : 0;

    // Faults in the DRAM copies, two devices each, and in a line the cache
    // never held, which the model learns from DRAM
    for (int i = 0; i < 8; i++) u_dram.make_bad(line + i, i % 10, (i + 4) % 10);
    u_dram.make_bad(cold, 2, 7);

    // A scrub alone
    send_scrub(line);
    drain();

    // Reads, atomics and a partial write queued behind the scrub
    send_scrub(line + 1);
    wait_scrubs();
    for (int k = 0; k < 4; k++) begin
      send_read(line + 1);
      send_amo(line + 1, 16 * k, OP_ADD, 3, k + 1, 0, tag);
    end
    send_write(line + 1, {16{32'h0bad_cafe}}, 64'h0000_00ff_0000_0000);
    drain();

    // Patrol reads of several lines in flight at once, with traffic beside
    // them, and the poisoned line
    for (int i = 2; i < 8; i++) send_scrub(line + i);
    for (int i = 0; i < 6; i++) send_amo(line + 32 + i, 0, OP_XOR, 3, i, 0, tag);
    wait_scrubs();
    for (int i = 2; i < 8; i++) send_read(line + i);
    drain();

    // A patrol read of a line the cache does not hold is not repaired
    touch(cold);
    send_scrub(cold);
    drain();

    // The cache still holds every repaired line, and serves reads of it
    hits = n_hit;
    for (int i = 0; i < 8; i++) send_read(line + i);
    drain();
    if (n_hit != hits + 8) fail($sformatf("%0d of 8 reads of repaired lines served", n_hit - hits));

    // Every repaired line was written back once, line 1 perhaps again by
    // atomics that came after its repaired turn, and reads of each from
    // DRAM return its data
    for (int i = 0; i < 8; i++) begin
      int now = u_dram.wr_seen.exists(line + i) ? u_dram.wr_seen[line+i] : 0;
      if (now < writes[i] + 1 || (i != 1 && now != writes[i] + 1)) begin
        fail($sformatf("line %h written %0d times after its repair", line + i, now - writes[i]));
      end
    end
    cfg_retain_enable <= 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 8; i++) send_read(line + i);
    drain();
    if (n_repair != 8) fail($sformatf("%0d patrol reads repaired, 8 expected", n_repair));
    if (u_dram.wr_seen.exists(cold)) fail("a patrol read of a line the cache did not hold wrote it back");
    $display("patrol repair: %0d patrol reads repaired", n_repair);
  endtask

  // Hot traffic with the enable cleared and set again at random, so that
  // codewords in the encoder meet a clear
  task automatic test_retain_toggle();
    fork
      begin
        repeat (n_ops * 2) begin
          @(posedge clk);
          if ($urandom_range(40) == 0) cfg_retain_enable <= !cfg_retain_enable;
        end
        cfg_retain_enable <= 1'b1;
      end
    join_none
    test_random(4, 12, 6, 3, 2, 1);
  endtask

  `include "snd_pipe_tb_yield.svh"

  // ==========================================================================
  // Class intakes and the LINES limit
  // ==========================================================================

  // An atomic of a given class and requester, whatever the defaults are
  task automatic send_amo_class(int cls, int src, line_addr_t line, int offset, int op, int size, opnd_t o0,
                                output bit [9:0] tag);
    amo_req_t r;
    get_tag(tag);
    r.src      = src[7:0];
    r.cls      = cls[1:0];
    r.line     = line;
    r.offset   = offset[5:0];
    r.op       = op[3:0];
    r.size     = size[2:0];
    r.tag      = tag;
    r.operand0 = o0;
    amo_q.push_back(r);
  endtask

  task automatic set_lines(int cls, int limit);
    cfg_limit_lines[8*cls+:8] <= limit[7:0];
  endtask

  function automatic int class_entries(int cls);
    return int'(u_dut.u_tracker.tk_class_count[8*cls+:8]);
  endfunction

  // LINES refusals, waits and entry peaks of each class
  int lines_refused[4];
  int lines_peak[4];
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.trk_stall_lines) lines_refused[u_dut.rq_class]++;
      for (int c = 0; c < 4; c++) begin
        if (class_entries(c) > lines_peak[c]) lines_peak[c] = class_entries(c);
      end
    end
  end

  // Writes of a set of lines since the start of the test
  function automatic int writes_of(line_addr_t base, int n);
    int w = 0;
    for (int i = 0; i < n; i++) if (u_dram.wr_seen.exists(base + i)) w += u_dram.wr_seen[base+i];
    return w;
  endfunction

  // Victim atomics of one class to its own resident lines, one every few
  // cycles, with the worst latency from handshake to response. The pipeline
  // bound is the 16 cycles at the ports less the port register and the
  // response return.
  localparam int VICTIM_BOUND = 14;

  task automatic victims(int cls, line_addr_t base, int lines, int count, int spacing, inout int worst);
    bit [9:0] tags[$];
    for (int k = 0; k < count; k++) begin
      bit [9:0] tag;
      send_amo_class(cls, 16 + k % 16, base + k % lines, 8 * (k % 8), OP_ADD, 3, k + 1, tag);
      tags.push_back(tag);
      repeat (spacing) @(posedge clk);
    end
    foreach (tags[i]) begin
      while (tag_busy[tags[i]]) @(posedge clk);
      if ($test$plusargs("trace_victims")) begin
        $display("victim tag %0d: handshake %0d, accepted %0d, response %0d", tags[i], amo_sent_cycle[tags[i]],
                 amo_acc_cycle[tags[i]], rsp_cycle[tags[i]]);
      end
      if (rsp_cycle[tags[i]] - amo_sent_cycle[tags[i]] > worst) worst = rsp_cycle[tags[i]] - amo_sent_cycle[tags[i]];
    end
  endtask

  task automatic make_resident(int cls, line_addr_t base, int lines);
    bit [9:0] tag;
    for (int i = 0; i < lines; i++) send_amo_class(cls, 16, base + i, 0, OP_ADD, 3, 1, tag);
    drain_responses();
    repeat (20) @(posedge clk);
  endtask

  // Class 0 misses on distinct lines at its LINES limit of 32 while class 1
  // hits its own buffered lines. The victims go on, and none of their lines
  // is written back early.
  task automatic test_class_lines();
    line_addr_t victim = 33'h0_0020_0000;
    line_addr_t aggressor = 33'h0_0021_0000;
    bit [9:0] tag;
    int worst = 0;
    int victim_writes;
    cfg_wb_delay <= 16'd200;
    cfg_admit_enable <= 1'b1;
    set_lines(0, 32);
    make_resident(1, victim, 8);
    victim_writes = writes_of(victim, 8);
    u_dram.rd_lat_min = 300;
    u_dram.rd_lat_max = 300;
    for (int i = 0; i < 128; i++) send_amo_class(0, 3, aggressor + i, 0, OP_ADD, 3, i, tag);
    repeat (40) @(posedge clk);
    victims(1, victim, 8, 150, 8, worst);
    $display("MEASURE class_lines: worst victim %0d cycles (bound %0d), class 0 peak %0d entries, %0d LINES refusals, %0d victim line writes",
             worst, VICTIM_BOUND, lines_peak[0], lines_refused[0], writes_of(victim, 8) - victim_writes);
    if (worst > VICTIM_BOUND) fail("victim atomics held back by a class at its LINES limit");
    if (lines_peak[0] > 32) fail("class 0 above its LINES limit");
    if (lines_refused[0] == 0) fail("class 0 never reached its LINES limit, the test does not do what it intends");
    if (writes_of(victim, 8) != victim_writes) fail("a victim line was written back early");
    drain();
    cfg_admit_enable <= 1'b0;
    set_lines(0, 255);
  endtask

  // Refusal at LINES and its release by a freed entry, a raised limit and
  // the enable cleared. A request joining a held entry is never refused.
  task automatic wait_refused(int cls, int bound, string what);
    int t0 = cyc;
    int seen = lines_refused[cls];
    while (lines_refused[cls] == seen && cyc - t0 < bound) @(posedge clk);
    if (lines_refused[cls] == seen) fail($sformatf("%s: class %0d never refused at LINES", what, cls));
  endtask

  task automatic test_lines_release();
    line_addr_t base = 33'h0_0022_0000;
    bit [9:0] tag;
    bit [9:0] join_tag;
    int t0;
    int acc_before;
    cfg_wb_delay <= 16'd0;
    cfg_admit_enable <= 1'b1;
    set_lines(2, 4);
    u_dram.rd_lat_min = 150;
    u_dram.rd_lat_max = 150;
    repeat (2) @(posedge clk);

    // Freed entries: 12 misses through a limit of 4
    for (int i = 0; i < 12; i++) send_amo_class(2, 9, base + i, 0, OP_ADD, 3, i, tag);
    wait_refused(2, 200, "freed entries");
    if (class_entries(2) != 4) fail($sformatf("class 2 holds %0d entries at its limit of 4", class_entries(2)));

    // A class at its limit of 0 joins a line held by another class
    set_lines(3, 0);
    @(posedge clk);
    send_amo_class(3, 10, base, 8, OP_ADD, 3, 77, join_tag);
    drain_responses();
    if (tag_busy[join_tag]) fail("join of a held line by a class at its LINES limit not answered");
    if (lines_refused[3] != 0 || lines_peak[3] != 0) fail("join of a held line refused at LINES or took an entry");
    if (lines_peak[2] > 4) fail($sformatf("class 2 peaked at %0d entries, limit 4", lines_peak[2]));
    set_lines(3, 255);

    // A raised limit lets a waiting class go within a few cycles
    set_lines(2, 2);
    repeat (2) @(posedge clk);
    for (int i = 0; i < 6; i++) send_amo_class(2, 9, base + 32 + i, 0, OP_ADD, 3, i, tag);
    wait_refused(2, 200, "raised limit");
    acc_before = n_acc;
    set_lines(2, 6);
    t0 = cyc;
    while (n_acc == acc_before && cyc - t0 < 20) @(posedge clk);
    $display("MEASURE lines_release: accepted %0d cycles after the limit was raised", cyc - t0);
    if (n_acc == acc_before || cyc - t0 > 4) fail("class waiting at LINES not released by a raised limit");
    drain_responses();

    // The enable cleared releases it too
    set_lines(2, 1);
    repeat (2) @(posedge clk);
    for (int i = 0; i < 4; i++) send_amo_class(2, 9, base + 64 + i, 0, OP_ADD, 3, i, tag);
    wait_refused(2, 200, "enable cleared");
    acc_before = n_acc;
    cfg_admit_enable <= 1'b0;
    t0 = cyc;
    while (n_acc == acc_before && cyc - t0 < 20) @(posedge clk);
    $display("MEASURE lines_release: accepted %0d cycles after the enable was cleared", cyc - t0);
    if (n_acc == acc_before || cyc - t0 > 4) fail("class waiting at LINES not released by the enable");
    drain();
    set_lines(2, 255);
  endtask

  // A vector op of class 0 at the store limit holds only class 0, the ops
  // behind it in its class included, while class 1 goes on
  task automatic test_class_vec();
    line_addr_t hot = 33'h0_0023_0000;
    line_addr_t victim = 33'h0_0024_0000;
    line_addr_t own = 33'h0_0025_0000;
    bit [9:0] tag;
    bit [9:0] own_tag;
    int t0;
    int worst = 0;
    int held_cycles = 0;
    bit still_held = 0;
    cfg_wb_delay <= 16'd5000;
    make_resident(1, victim, 4);
    make_resident(0, own, 1);
    u_dram.rd_lat_min = 600;
    u_dram.rd_lat_max = 600;
    amo_next_cls = 0;
    for (int k = 0; k < 100; k++) send_vec(hot, k % 2, rand_vec_line(k % 2), tag);
    send_amo_class(0, 4, own, 8, OP_ADD, 3, 5, own_tag);
    t0 = cyc;
    while (!u_dut.u_class_intake.cl_wait_vec_q[0] && cyc - t0 < 400) @(posedge clk);
    if (!u_dut.u_class_intake.cl_wait_vec_q[0]) fail("class 0 never waited at the vector store limit");
    fork
      begin
        while (u_dut.u_class_intake.cl_wait_vec_q[0]) begin
          @(posedge clk);
          held_cycles++;
          if (u_dut.u_class_intake.cl_wait_vec_q[0] && acc_valid && acc_class == 2'd0) fail("class 0 accepted while it waits");
        end
      end
      begin
        victims(1, victim, 4, 40, 5, worst);
        still_held = u_dut.u_class_intake.cl_wait_vec_q[0];
      end
    join
    $display("MEASURE class_vec: worst victim %0d cycles (bound %0d), class 0 held %0d cycles at the store limit",
             worst, VICTIM_BOUND, held_cycles);
    if (worst > VICTIM_BOUND) fail("victims held back by a vector op of another class");
    if (!still_held) fail("class 0 stopped waiting before the victims were done, the test does not do what it intends");
    drain();
    if (!u_dram.wr_seen.exists(hot)) fail("the vector line was never written back");
    cfg_wb_delay <= 16'd64;
  endtask

  // Random traffic over four classes and many requesters, with small
  // LINES limits that change at random. Each class must keep its order.
  int n_classes = 1;

  task automatic lines_toggle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if ($urandom_range(150) == 0) set_lines($urandom_range(3), 1 + $urandom_range(8));
      if ($test$plusargs("enable_toggle") && $urandom_range(300) == 0) cfg_admit_enable <= !cfg_admit_enable;
    end
  endtask

  // Every class intake full, then reset; a request in the first cycle after
  // reset is accepted
  task automatic test_class_reset();
    line_addr_t base = 33'h0_0026_0000;
    for (int round = 0; round < 2; round++) begin
      bit [9:0] tag;
      int t0;
      cfg_admit_enable <= 1'b1;
      cfg_limit_lines  <= '0;
      repeat (2) @(posedge clk);
      for (int i = 0; i < 24; i++) send_amo_class(i % 4, i, base + 64 * round + i, 0, OP_ADD, 3, i, tag);
      t0 = cyc;
      while (u_dut.u_class_intake.cl_count != {4{3'd4}} && cyc - t0 < 100) @(posedge clk);
      if (u_dut.u_class_intake.cl_count != {4{3'd4}}) fail($sformatf("class intakes not full: %h", u_dut.u_class_intake.cl_count));
      #1 rst_n = 1'b0;
      @(posedge clk);
      amo_q.delete();
      amo_sent.delete();
      exp_rsp.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
      tags_out = 0;
      cfg_limit_lines <= '1;
      cfg_admit_enable <= round[0];
      repeat (3) @(posedge clk);
      if (u_dut.u_class_intake.cl_valid != '0 || u_dut.amo_pop != '0) fail("class intakes not cleared by reset");
      for (int c = 0; c < 4; c++) if (class_entries(c) != 0) fail("class entry count not cleared by reset");
      t0 = n_acc;
      #1 rst_n = 1'b1;
      for (int c = 0; c < 4; c++) send_amo_class(c, 40 + c, base + 200 + 8 * round + c, 0, OP_ADD, 3, c, tag);
      // Handshake in the first cycle after the release, acceptance in the
      // next, counted by the monitor at the edge after it
      repeat (4) @(posedge clk);
      if (n_acc == t0) fail("nothing accepted in the cycle after the first access");
      drain();
    end
    cfg_admit_enable <= 1'b0;
  endtask

  `include "snd_pipe_tb_class_wait.svh"
  `include "snd_pipe_tb_lines_live.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("n=%d", n_ops));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("vec=%d", vec_pct));
    void'($value$plusargs("watchdog=%d", watchdog));
    if ($test$plusargs("strict")) cfg_strict <= 1;
    if ($test$plusargs("retain")) cfg_retain_enable <= 1;
    if ($test$plusargs("admit")) cfg_admit_enable <= 1;
    void'($value$plusargs("classes=%d", n_classes));
    if ($value$plusargs("lines=%d", seed)) begin
      cfg_admit_enable <= 1;
      cfg_limit_lines  <= {4{8'(seed)}};
    end
    if ($test$plusargs("lines_toggle")) begin
      fork
        lines_toggle(200000);
      join_none
    end
    if ($value$plusargs("min_ops=%d", seed)) cfg_retain_min_ops <= 8'(seed);
    if ($value$plusargs("wb_delay=%d", seed)) cfg_wb_delay <= 16'(seed);
    if ($value$plusargs("yield_ops=%d", seed)) cfg_yield_ops <= 7'(seed);
    if ($value$plusargs("ce=%d", seed)) u_dram.ce_pct = seed;
    if ($value$plusargs("wr_credits=%d", seed)) u_dram.wr_credits = seed;
    if ($test$plusargs("wr_credit_at_done")) u_dram.wr_credit_at_done = 1;
    if ($value$plusargs("wlat=%d", seed)) begin
      u_dram.wr_lat_min = seed;
      u_dram.wr_lat_max = seed;
    end
    if ($value$plusargs("lat=%d", seed)) begin
      u_dram.rd_lat_min = seed;
      u_dram.rd_lat_max = seed;
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (100) @(posedge clk);

    if ($test$plusargs("rsp_stall")) begin
      fork
        forever begin
          @(posedge clk);
          rsp_ready <= ($urandom_range(99) < 60);
        end
      join_none
    end

    case (test_name)
      "random":         test_random(16, 200, 5, 3, 3, 1);
      "hot":            test_random(4, 8, 6, 2, 2, 1);
      "mode_switch":    test_random(8, 40, 5, 3, 3, 1);
      "hit_latency":    test_hit_latency();
      "fold":           test_fold();
      "fadd_chain":     test_fadd_chain();
      "rmw_amo":        test_rmw_rate(0);
      "rmw_pwrite":     test_rmw_rate(1);
      "rmw_mixed":      test_rmw_rate(0, 1);
      "wb_race":        test_wb_race();
      "wp_race":        test_wp_race();
      "release_race":   test_release_race();
      "poison_timing":  test_poison_timing();
      "strict_dirty":   test_strict_dirty();
      "store_full":     test_store_full();
      "full_resources": test_full_resources();
      "scrub":          test_scrub();
      "errors":         test_errors();
      "reset_mid":      test_reset_mid();
      "exhaust":        test_exhaust();
      "held":           test_held();
      "yield":          test_yield(1'b0);
      "yield_fp":       test_yield(1'b1);
      "yield_lower":    test_yield_lower();
      "yield_switch":   test_yield_switch();
      "retain_latency": test_retain_latency();
      "retain_toggle":  test_retain_toggle();
      "retain_min_ops": test_retain_min_ops();
      "patrol_repair":  test_patrol_repair();
      "vec_latency":    test_vec_latency();
      "vec_fold":       test_vec_fold();
      "vec_contexts":   test_vec_contexts();
      "vec_rmw":        test_vec_rmw();
      "vec_limit":      test_vec_limit();
      "class_lines":    test_class_lines();
      "lines_release":  test_lines_release();
      "class_vec":      test_class_vec();
      "class_reset":    test_class_reset();
      "class_wait":     test_class_wait();
      "lines_idle":     test_lines_idle();
      "lines_busy":     test_lines_busy();
      default:          fail({"unknown test ", test_name});
    endcase

    drain();
    cfg_wb_delay <= 16'd0;
    drain();
    check_memory();
    if (u_dram.errors != 0) errors += u_dram.errors;
    if (cfg_retain_enable || n_lookup != 0) begin
      $display("MEASURE retain: %0d lookups, %0d hits, %0d DRAM reads", n_lookup, n_hit, u_dram.reads);
    end
    if (n_classes > 1 || lines_refused.sum() != 0) begin
      $display("classes: LINES refusals %0d %0d %0d %0d, peak entries %0d %0d %0d %0d", lines_refused[0],
               lines_refused[1], lines_refused[2], lines_refused[3], lines_peak[0], lines_peak[1], lines_peak[2],
               lines_peak[3]);
    end
    if ($value$plusargs("min_hits=%d", seed) && n_hit < seed) begin
      fail($sformatf("%0d cache hits, the test expects at least %0d", n_hit, seed));
    end
    if (rob_kept.size() != 0) fail($sformatf("%0d reorder slots kept and never read back", rob_kept.size()));
    if (n_kept != 0 || $test$plusargs("min_held")) begin
      $display("MEASURE held lines: %0d reorder slots kept, %0d read back", n_kept, n_back);
    end
    if ($value$plusargs("min_held=%d", seed) && n_kept < seed) begin
      fail($sformatf("%0d lines held in reorder slots, the test expects at least %0d", n_kept, seed));
    end
    $display("%0d accepted, %0d responses, %0d reads returned, %0d writes accepted, %0d DRAM reads, %0d DRAM writes",
             n_acc, n_rsp, n_rob, n_wr_accept, u_dram.reads, u_dram.writes);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
