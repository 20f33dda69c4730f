// ============================================================================
// snd_top_cov.sv : cover points of the engine ports
// ============================================================================

module snd_top_cov
  import snd_ecc_model_pkg::*;
(
    input logic         clk,
    input logic         rst_n,

    // AXI4
    input logic [ 39:0] axi_awaddr,
    input logic [  7:0] axi_awlen,
    input logic [  2:0] axi_awsize,
    input logic [  1:0] axi_awburst,
    input logic         axi_awlock,
    input logic         axi_awvalid,
    input logic         axi_awready,
    input logic [ 63:0] axi_wstrb,
    input logic         axi_wvalid,
    input logic         axi_wready,
    input logic         axi_bvalid,
    input logic         axi_bready,
    input logic [  7:0] axi_arlen,
    input logic [  2:0] axi_arsize,
    input logic [  1:0] axi_arburst,
    input logic         axi_arlock,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [  7:0] axi_rid,
    input logic [  1:0] axi_rresp,
    input logic         axi_rlast,
    input logic         axi_ruser,
    input logic         axi_rvalid,
    input logic         axi_rready,

    // Atomic port
    input logic         amo_req_valid,
    input logic         amo_req_ready,
    input logic [  3:0] amo_req_op,
    input logic [  2:0] amo_req_size,
    input logic [ 39:0] amo_req_addr,
    input logic         amo_rsp_valid,
    input logic         amo_rsp_ready,
    input logic [  1:0] amo_rsp_status,

    // APB and interrupt
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [ 11:0] apb_paddr,
    input logic [ 31:0] apb_pwdata,
    input logic [  3:0] apb_pstrb,
    input logic         apb_pslverr,
    input logic         irq,

    // Pipeline responses
    input logic         rsp0_valid,
    input logic         rsp1_valid,

    // Scheduler commands and returns, by subchannel
    input logic [  1:0] rd_cmd_valid,
    input logic [ 32:0] rd_cmd_addr0,
    input logic [ 32:0] rd_cmd_addr1,
    input logic [  1:0] wr_cmd_valid,
    input logic [ 32:0] wr_cmd_addr0,
    input logic [ 32:0] wr_cmd_addr1,
    input logic [639:0] wr_cmd_data0,
    input logic [639:0] wr_cmd_data1,
    input logic [  1:0] rd_data_valid,

    // Accept interfaces and retained line cache observation points
    input logic [  1:0] acc_valid,
    input logic [  2:0] acc_kind0,
    input logic [  2:0] acc_kind1,
    input logic [ 32:0] acc_line0,
    input logic [ 32:0] acc_line1,
    input logic [  1:0] ret_lookup_valid,
    input logic [  1:0] ret_hit_valid,
    input logic [ 32:0] ret_line0,
    input logic [ 32:0] ret_line1,
    input logic [  1:0] ret_repair_valid,

    // Admission observation points, the requester numbers of responses and
    // the settings the pipelines take
    input logic [  9:0] amo_rsp_tag,
    input logic         adm_valid,
    input logic [  7:0] adm_src,
    input logic [  1:0] adm_class,
    input logic         adm_counted,
    input logic         adm_held,
    input logic         adm_legal,
    input logic         adm_pipe,
    input logic         done_valid,
    input logic [  7:0] done_src,
    input logic [  3:0] amo_pop0,
    input logic [  3:0] amo_pop1,
    input logic [  1:0] acc_class0,
    input logic [  1:0] acc_class1,
    input logic [  9:0] acc_ref0,
    input logic [  9:0] acc_ref1,
    input logic         cfg_admit_enable,
    input logic [ 31:0] cfg_limit_lines,
    input logic [  6:0] cfg_yield_ops
);

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] ST_POISON = 2'd1;
  localparam logic [1:0] ST_SLVERR = 2'd2;
  localparam logic [1:0] ST_DECERR = 2'd3;
  localparam logic [3:0] OP_LAST = 4'd10;
  localparam logic [3:0] OP_FADD = 4'd10;

  wire aw_take = axi_awvalid && axi_awready;
  wire w_take = axi_wvalid && axi_wready;
  wire ar_take = axi_arvalid && axi_arready;
  wire r_take = axi_rvalid && axi_rready;
  wire amo_take = amo_req_valid && amo_req_ready;
  wire rsp_take = amo_rsp_valid && amo_rsp_ready;

  // --------------------------------------------------------------------------
  // AXI bursts
  // --------------------------------------------------------------------------

  c_axi_ar_incr : cover property (@(posedge clk) rst_n && ar_take && axi_arburst == BURST_INCR);
  c_axi_ar_wrap : cover property (@(posedge clk) rst_n && ar_take && axi_arburst == BURST_WRAP);
  c_axi_ar_fixed : cover property (@(posedge clk) rst_n && ar_take && axi_arburst == BURST_FIXED);
  c_axi_aw_incr : cover property (@(posedge clk) rst_n && aw_take && axi_awburst == BURST_INCR);
  c_axi_aw_wrap : cover property (@(posedge clk) rst_n && aw_take && axi_awburst == BURST_WRAP);
  c_axi_aw_fixed : cover property (@(posedge clk) rst_n && aw_take && axi_awburst == BURST_FIXED);
  c_axi_ar_narrow : cover property (@(posedge clk) rst_n && ar_take && axi_arsize < 3'd6);
  c_axi_aw_narrow : cover property (@(posedge clk) rst_n && aw_take && axi_awsize < 3'd6);
  c_axi_ar_long : cover property (@(posedge clk) rst_n && ar_take && axi_arlen >= 8'd15);
  c_axi_aw_long : cover property (@(posedge clk) rst_n && aw_take && axi_awlen >= 8'd15);
  c_axi_lock : cover property (@(posedge clk) rst_n && ((aw_take && axi_awlock) || (ar_take && axi_arlock)));
  c_axi_aw_unaligned : cover property (@(posedge clk) rst_n && aw_take && axi_awaddr[5:0] != 6'd0 &&
      axi_awsize != 3'd0);

  // --------------------------------------------------------------------------
  // AXI write beats and responses
  // --------------------------------------------------------------------------

  c_axi_w_full : cover property (@(posedge clk) rst_n && w_take && axi_wstrb == '1);
  c_axi_w_partial : cover property (@(posedge clk) rst_n && w_take && axi_wstrb != '1 && axi_wstrb != '0);
  c_axi_w_no_strobe : cover property (@(posedge clk) rst_n && w_take && axi_wstrb == '0);
  c_axi_b_stall : cover property (@(posedge clk) rst_n && axi_bvalid && !axi_bready);

  // A read burst that another ID interleaves before its last beat
  logic       r_open_q;
  logic [7:0] r_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q <= 1'b0;
      r_id_q   <= '0;
    end else if (r_take) begin
      r_open_q <= !axi_rlast;
      r_id_q   <= axi_rid;
    end
  end

  c_axi_r_interleave : cover property (@(posedge clk) rst_n && r_take && r_open_q && axi_rid != r_id_q);
  c_axi_r_slverr : cover property (@(posedge clk) rst_n && r_take && axi_rresp == RESP_SLVERR);
  c_axi_r_poison : cover property (@(posedge clk) rst_n && r_take && axi_ruser);
  c_axi_r_stall : cover property (@(posedge clk) rst_n && axi_rvalid && !axi_rready);

  // --------------------------------------------------------------------------
  // Atomic requests
  // --------------------------------------------------------------------------

  wire       size_legal = (amo_req_size >= 3'd2) && (amo_req_size <= 3'd4);
  wire       op_legal = amo_req_op <= OP_LAST;
  wire       fadd_wide = (amo_req_op == OP_FADD) && (amo_req_size == 3'd4);
  wire [3:0] align_mask = (amo_req_size == 3'd2) ? 4'h3 : (amo_req_size == 3'd3) ? 4'h7 : 4'hf;
  wire       legal = size_legal && op_legal && !fadd_wide && (amo_req_addr[3:0] & align_mask) == 4'd0;

  c_amo_swap : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd0);
  c_amo_add : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd1);
  c_amo_and : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd2);
  c_amo_or : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd3);
  c_amo_xor : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd4);
  c_amo_min : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd5);
  c_amo_max : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd6);
  c_amo_minu : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd7);
  c_amo_maxu : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd8);
  c_amo_cas : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == 4'd9);
  c_amo_fadd32 : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == OP_FADD &&
      amo_req_size == 3'd2);
  c_amo_fadd64 : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_op == OP_FADD &&
      amo_req_size == 3'd3);
  c_amo_size4 : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_size == 3'd2);
  c_amo_size8 : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_size == 3'd3);
  c_amo_size16 : cover property (@(posedge clk) rst_n && amo_take && legal && amo_req_size == 3'd4);
  c_amo_illegal_op : cover property (@(posedge clk) rst_n && amo_take && !op_legal);
  c_amo_illegal_size : cover property (@(posedge clk) rst_n && amo_take && op_legal && !size_legal);
  c_amo_illegal_fadd16 : cover property (@(posedge clk) rst_n && amo_take && fadd_wide);
  c_amo_misaligned : cover property (@(posedge clk) rst_n && amo_take && op_legal && size_legal && !fadd_wide &&
      (amo_req_addr[3:0] & align_mask) != 4'd0);

  // --------------------------------------------------------------------------
  // Atomic responses
  // --------------------------------------------------------------------------

  c_amo_rsp_poison : cover property (@(posedge clk) rst_n && rsp_take && amo_rsp_status == ST_POISON);
  c_amo_rsp_slverr : cover property (@(posedge clk) rst_n && rsp_take && amo_rsp_status == ST_SLVERR);
  c_amo_rsp_decerr : cover property (@(posedge clk) rst_n && rsp_take && amo_rsp_status == ST_DECERR);
  c_amo_rsp_stall : cover property (@(posedge clk) rst_n && amo_rsp_valid && !amo_rsp_ready);
  c_amo_rsp_both_pipes : cover property (@(posedge clk) rst_n && rsp0_valid && rsp1_valid);

  // --------------------------------------------------------------------------
  // Registers and interrupt
  // --------------------------------------------------------------------------

  wire apb_access = apb_psel && apb_penable;

  c_apb_unmapped : cover property (@(posedge clk) rst_n && apb_access && apb_pslverr);
  c_apb_partial_strobe : cover property (@(posedge clk) rst_n && apb_access && apb_pwrite && apb_pstrb != 4'hf &&
      apb_pstrb != 4'h0);
  c_irq_rise : cover property (@(posedge clk) rst_n && !irq ##1 irq);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic out_of_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  c_reset_first_cycle : cover property (@(posedge clk) rst_n && !out_of_reset_q &&
      (aw_take || ar_take || amo_take || apb_psel));
  c_reset_mid_traffic : cover property (@(posedge clk)
      rst_n && (axi_arvalid || axi_awvalid || amo_req_valid || axi_rvalid || amo_rsp_valid) ##1 !rst_n);

  // --------------------------------------------------------------------------
  // Retained line cache
  // --------------------------------------------------------------------------

  localparam logic [11:0] REG_RETAIN_CTRL = 12'h070;
  localparam logic [2:0] KIND_SCRUB = 3'd4;

  // ENABLE as written, whether it was ever set since reset, and whether a
  // read was served since it was last set. Entries are only invalidated by a
  // clear of ENABLE or by reset, so a served read proves a valid entry.
  logic retain_on_q;
  logic retain_was_on_q;
  logic retain_served_q;
  logic [1:0] hit_q;
  logic [1:0] hit_qq;

  wire ctrl_write = apb_psel && apb_penable && apb_pwrite && apb_paddr == REG_RETAIN_CTRL && apb_pstrb[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retain_on_q     <= 1'b0;
      retain_was_on_q <= 1'b0;
      retain_served_q <= 1'b0;
      hit_q           <= '0;
      hit_qq          <= '0;
    end else begin
      if (ctrl_write) retain_on_q <= apb_pwdata[0];
      if (ctrl_write && apb_pwdata[0]) retain_was_on_q <= 1'b1;
      if (ctrl_write) retain_served_q <= 1'b0;
      else if (ret_hit_valid != '0) retain_served_q <= 1'b1;
      hit_q  <= ret_hit_valid;
      hit_qq <= hit_q;
    end
  end

  // Per line of each subchannel: whether its last read other than a patrol
  // read was served, whether its last DRAM command other than a patrol read
  // was a read, and the kinds accepted since its last read
  bit       served_last[bit [33:0]];
  bit       read_last[bit [33:0]];
  bit [4:0] kinds_since[bit [33:0]];
  logic     retain_write_seen;
  logic     patrol_retained_seen;
  logic     poison_retained_seen;

  function automatic bit poisoned(logic [639:0] cw);
    int    status;
    int    device;
    bit    marked;
    line_t data;
    snd_ecc_model_pkg::decode(cw, 0, 0, status, data, device, marked);
    return status == DEC_POISON;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    bit [33:0] acc_key;
    bit [33:0] hit_key;
    bit [33:0] rd_key;
    bit [33:0] wr_key;
    if (!rst_n) begin
      served_last.delete();
      read_last.delete();
      kinds_since.delete();
      retain_write_seen    <= 1'b0;
      patrol_retained_seen <= 1'b0;
      poison_retained_seen <= 1'b0;
    end else begin
      retain_write_seen    <= 1'b0;
      patrol_retained_seen <= 1'b0;
      poison_retained_seen <= 1'b0;
      if (ctrl_write && !apb_pwdata[0]) served_last.delete();
      for (int sub = 0; sub < 2; sub++) begin
        acc_key = {(sub == 1) ? acc_line1 : acc_line0, sub[0]};
        hit_key = {(sub == 1) ? ret_line1 : ret_line0, sub[0]};
        rd_key  = {(sub == 1) ? rd_cmd_addr1 : rd_cmd_addr0, sub[0]};
        wr_key  = {(sub == 1) ? wr_cmd_addr1 : wr_cmd_addr0, sub[0]};
        if (acc_valid[sub])
          kinds_since[acc_key] = (kinds_since.exists(acc_key) ? kinds_since[acc_key] : 5'd0) |
              (5'd1 << ((sub == 1) ? acc_kind1 : acc_kind0));
        if (ret_hit_valid[sub]) begin
          if (read_last.exists(hit_key) && read_last[hit_key]) retain_write_seen <= 1'b1;
          served_last[hit_key] = 1'b1;
          kinds_since.delete(hit_key);
        end
        // A patrol read leaves the cache as it was
        if (rd_cmd_valid[sub]) begin
          if (kinds_since.exists(rd_key) && kinds_since[rd_key] == (5'd1 << KIND_SCRUB)) begin
            if (served_last.exists(rd_key) && served_last[rd_key] && retain_on_q) patrol_retained_seen <= 1'b1;
          end else begin
            served_last[rd_key] = 1'b0;
            read_last[rd_key]   = 1'b1;
          end
          kinds_since.delete(rd_key);
        end
        if (wr_cmd_valid[sub]) begin
          if (served_last.exists(wr_key) && served_last[wr_key] && retain_on_q &&
              poisoned((sub == 1) ? wr_cmd_data1 : wr_cmd_data0))
            poison_retained_seen <= 1'b1;
          read_last[wr_key] = 1'b0;
        end
      end
    end
  end

  c_ret_served : cover property (@(posedge clk) rst_n && ret_hit_valid != '0);
  c_ret_miss : cover property (@(posedge clk) rst_n && (ret_lookup_valid & ~ret_hit_valid) != '0);
  c_ret_served_wait : cover property (@(posedge clk) rst_n && ((hit_q | hit_qq) & rd_data_valid) != '0);
  c_ret_retain_write : cover property (@(posedge clk) rst_n && retain_write_seen);
  c_ret_disable_valid : cover property (@(posedge clk) rst_n && ctrl_write && !apb_pwdata[0] && retain_on_q &&
      retain_served_q);
  c_ret_lookup_disabled : cover property (@(posedge clk) rst_n && rd_cmd_valid != '0 && !retain_on_q &&
      retain_was_on_q);
  c_ret_patrol_retained : cover property (@(posedge clk) rst_n && patrol_retained_seen);
  c_ret_poison_retained : cover property (@(posedge clk) rst_n && poison_retained_seen);
  c_ret_patrol_repair : cover property (@(posedge clk) rst_n && ret_repair_valid != '0);

  // --------------------------------------------------------------------------
  // Requester admission limits
  // --------------------------------------------------------------------------

  localparam logic [11:0] REG_ADMIT_CLASS = 12'h1c0;
  localparam logic [2:0] KIND_AMO = 3'd3;
  localparam int INTAKE_WAIT = 16;

  c_admit_at_once : cover property (@(posedge clk) rst_n && adm_valid && adm_counted && !adm_held);
  c_admit_waited : cover property (@(posedge clk) rst_n && adm_valid && adm_counted && adm_held);
  c_admit_fenced : cover property (@(posedge clk) rst_n && adm_valid && !adm_counted && !adm_held);
  c_admit_fenced_held : cover property (@(posedge clk) rst_n && adm_valid && !adm_counted && adm_held);

  // Outstanding counts of the requesters, from admissions and the counted
  // response handshakes
  int   requester_count[256];
  logic class_write_deferred_q;

  wire  class_write = apb_psel && apb_penable && apb_pwrite && apb_pstrb != 4'h0 &&
      apb_paddr >= REG_ADMIT_CLASS && apb_paddr < REG_ADMIT_CLASS + 12'd64 && apb_paddr[1:0] == 2'd0;

  // Class table as written, for the entries a write changes
  logic [31:0] class_table[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (requester_count[r]) requester_count[r] = 0;
      foreach (class_table[n]) class_table[n] = '0;
      class_write_deferred_q <= 1'b0;
    end else begin
      logic [31:0] written;
      logic [31:0] mask;
      int          n;
      class_write_deferred_q <= 1'b0;
      if (class_write) begin
        n       = int'(apb_paddr - REG_ADMIT_CLASS) / 4;
        mask    = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
        written = (class_table[n] & ~mask) | (apb_pwdata & mask);
        for (int i = 0; i < 16; i++)
          if (written[2*i+:2] != class_table[n][2*i+:2] && requester_count[16*n+i] > 0)
            class_write_deferred_q <= 1'b1;
        class_table[n] = written;
      end
      if (adm_valid && adm_counted) requester_count[adm_src]++;
      if (done_valid && requester_count[done_src] > 0) requester_count[done_src]--;
    end
  end

  c_admit_class_deferred : cover property (@(posedge clk) rst_n && class_write_deferred_q);

  // A LINES refusal as the ports show it: with ENABLE set and a LINES limit
  // below its largest value, a class keeps a request in its intake of a
  // pipeline for INTAKE_WAIT cycles with no place given back, while the
  // tracker accepts atomics of other classes. Other resources the class
  // lacks look the same, so the tests that aim at this point hold every
  // other resource free.
  int intake[2][4];
  int intake_wait[2][4];
  logic [1:0] lines_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (intake[p, c]) begin
        intake[p][c]      = 0;
        intake_wait[p][c] = 0;
      end
      lines_wait_q <= '0;
    end else begin
      logic [1:0] seen;
      seen = '0;
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 4; c++) begin
          logic pop;
          logic other;
          pop   = (p == 0) ? amo_pop0[c] : amo_pop1[c];
          other = acc_valid[p] && ((p == 0) ? acc_kind0 : acc_kind1) == KIND_AMO &&
              ((p == 0) ? acc_class0 : acc_class1) != 2'(c);
          if (pop && intake[p][c] > 0) intake[p][c]--;
          if (adm_valid && adm_counted && adm_legal && int'(adm_pipe) == p && int'(adm_class) == c)
            intake[p][c]++;
          if (intake[p][c] == 0 || pop || !cfg_admit_enable || cfg_limit_lines[8*c+:8] == 8'hff)
            intake_wait[p][c] = 0;
          else intake_wait[p][c]++;
          if (intake_wait[p][c] >= INTAKE_WAIT && other) seen[p] = 1'b1;
        end
      end
      lines_wait_q <= seen;
    end
  end

  c_admit_lines_refused : cover property (@(posedge clk) rst_n && lines_wait_q != '0);

  // A yield as the ports show it: with YIELD_OPS below its reset value, a
  // line is answered while four other lines of its pipeline still hold
  // atomics accepted before its own. Only a context that ended its turn with
  // ops queued can have let it in.
  longint      now;
  longint      acc_at[1024];
  logic [33:0] tag_line[1024];
  longint      line_oldest[logic [33:0]][$];
  logic        yield_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now = 0;
      line_oldest.delete();
      yield_seen_q <= 1'b0;
    end else begin
      now++;
      yield_seen_q <= 1'b0;
      if (rsp_take) begin
        logic [33:0] key;
        int          older;
        key   = tag_line[amo_rsp_tag];
        older = 0;
        if (line_oldest.exists(key)) begin
          foreach (line_oldest[other_line])
            if (other_line != key && other_line[0] == key[0] && line_oldest[other_line].size() > 0 &&
                line_oldest[other_line][0] < acc_at[amo_rsp_tag])
              older++;
          for (int i = 0; i < line_oldest[key].size(); i++)
            if (line_oldest[key][i] == acc_at[amo_rsp_tag]) begin
              line_oldest[key].delete(i);
              break;
            end
          if (line_oldest[key].size() == 0) line_oldest.delete(key);
        end
        if (older >= 4 && cfg_yield_ops < 7'd64) yield_seen_q <= 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (acc_valid[p] && ((p == 0) ? acc_kind0 : acc_kind1) == KIND_AMO) begin
          logic [9:0]  tag;
          logic [33:0] key;
          tag           = (p == 0) ? acc_ref0 : acc_ref1;
          key           = {(p == 0) ? acc_line0 : acc_line1, p[0]};
          acc_at[tag]   = now;
          tag_line[tag] = key;
          line_oldest[key].push_back(now);
        end
      end
    end
  end

  c_admit_yield : cover property (@(posedge clk) rst_n && yield_seen_q);

endmodule
