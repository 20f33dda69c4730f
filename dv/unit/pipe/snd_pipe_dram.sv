// ============================================================================
// snd_pipe_dram.sv : scheduler and DRAM model for the pipeline testbench
// ============================================================================

module snd_pipe_dram (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         rd_cmd_valid,
    input  logic [ 32:0] rd_cmd_addr,
    input  logic [  6:0] rd_cmd_id,
    output logic         rd_credit,
    input  logic         wr_cmd_valid,
    input  logic [ 32:0] wr_cmd_addr,
    input  logic [  6:0] wr_cmd_id,
    input  logic [639:0] wr_cmd_data,
    output logic         wr_credit,
    output logic         rd_data_valid,
    output logic [  6:0] rd_data_id,
    output logic [639:0] rd_data,
    output logic         wr_done_valid,
    output logic [  6:0] wr_done_id,
    input  logic         mark_valid,
    input  logic [  3:0] mark_device
);

  import snd_pipe_tb_pkg::*;
  import snd_ecc_model_pkg::*;

  // --------------------------------------------------------------------------
  // Knobs, set by the test
  // --------------------------------------------------------------------------

  int rd_credits = 96;
  int wr_credits = 16;
  int rd_lat_min = 20;
  int rd_lat_max = 60;
  int wr_lat_min = 10;
  int wr_lat_max = 40;
  bit hold_wr_credits = 0;
  bit hold_rd_credits = 0;
  bit wr_credit_at_done = 0;  // a write credit comes back with its completion
  int ce_pct = 0;          // single-device error on a read return
  int mark_pct = 0;        // error on the marked device
  int errors = 0;

  // --------------------------------------------------------------------------
  // Storage and statistics
  // --------------------------------------------------------------------------

  cw_t mem[line_addr_t];
  int  reads = 0;
  int  writes = 0;
  int  wr_seen[line_addr_t];
  int  cycle = 0;

  typedef struct {
    int         due;
    bit [6:0]   id;
    line_addr_t line;
    cw_t        cw;
  } op_t;

  op_t rd_pend[$];
  op_t wr_pend[$];
  bit  busy_line[line_addr_t];
  bit  busy_rd_id[int];
  bit  busy_wr_id[int];
  int  rd_tokens;
  int  wr_tokens;
  int  rd_held;            // credits the engine holds
  int  wr_held;

  // A write credit comes back as its command is taken, or with its
  // completion, which bounds the writes in flight by the credits
  wire wr_back = wr_credit_at_done ? wr_done_valid : wr_cmd_valid;

  // Error events the engine must report, in fill order
  event_t events[$];

  function automatic cw_t stored(line_addr_t line);
    if (mem.exists(line)) return mem[line];
    return encode(initial_line(line), 1'b0);
  endfunction

  // Make a line's stored copy uncorrectable, or poisoned
  function automatic void make_bad(line_addr_t line, int dev_a, int dev_b);
    cw_t cw = stored(line);
    for (int j = 0; j < 8; j++) begin
      cw = put_sym(cw, dev_a, j, get_sym(cw, dev_a, j) ^ 8'h5a ^ j[7:0]);
      cw = put_sym(cw, dev_b, j, get_sym(cw, dev_b, j) ^ 8'hc3 ^ {j[3:0], 4'h0});
    end
    mem[line] = cw;
  endfunction

  function automatic void make_poisoned(line_addr_t line);
    mem[line] = encode(cw_to_data(stored(line)), 1'b1);
  endfunction

  function automatic int lat(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit outstanding();
    return (rd_pend.size() != 0) || (wr_pend.size() != 0);
  endfunction

  // Single-device error in every codeword, at least one symbol nonzero
  function automatic cw_t device_error(cw_t cw, int dev);
    for (int j = 0; j < 8; j++) begin
      bit [7:0] e = $urandom_range(255);
      if (j == 0 && e == 0) e = 8'h01;
      cw = put_sym(cw, dev, j, get_sym(cw, dev, j) ^ e);
    end
    return cw;
  endfunction

  // --------------------------------------------------------------------------
  // Commands and returns
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Writes in flight land or not, at random
      foreach (wr_pend[i]) begin
        if ($urandom_range(1)) mem[wr_pend[i].line] = wr_pend[i].cw;
      end
      rd_pend.delete();
      wr_pend.delete();
      busy_line.delete();
      busy_rd_id.delete();
      busy_wr_id.delete();
      events.delete();
      rd_tokens     <= rd_credits;
      wr_tokens     <= wr_credits;
      rd_held       <= 0;
      wr_held       <= 0;
      rd_credit     <= 1'b0;
      wr_credit     <= 1'b0;
      rd_data_valid <= 1'b0;
      wr_done_valid <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Credit grants, one pulse per cycle
      rd_credit <= 1'b0;
      wr_credit <= 1'b0;
      if (rd_tokens > 0 && !hold_rd_credits) begin
        rd_credit <= 1'b1;
        rd_tokens <= rd_tokens - 1 + (rd_cmd_valid ? 1 : 0);
      end else if (rd_cmd_valid) begin
        rd_tokens <= rd_tokens + 1;
      end
      if (wr_tokens > 0 && !hold_wr_credits) begin
        wr_credit <= 1'b1;
        wr_tokens <= wr_tokens - 1 + (wr_back ? 1 : 0);
      end else if (wr_back) begin
        wr_tokens <= wr_tokens + 1;
      end
      rd_held <= rd_held + (rd_credit ? 1 : 0) - (rd_cmd_valid ? 1 : 0);
      wr_held <= wr_held + (wr_credit ? 1 : 0) - (wr_cmd_valid ? 1 : 0);

      if (rd_cmd_valid) begin
        op_t o;
        reads++;
        if (rd_held == 0) begin
          $error("dram: read command without a credit");
          errors++;
        end
        if (busy_line.exists(rd_cmd_addr)) begin
          $error("dram: read of line %h while an operation on it is outstanding", rd_cmd_addr);
          errors++;
        end
        if (busy_rd_id.exists(rd_cmd_id)) begin
          $error("dram: read id %0d already outstanding", rd_cmd_id);
          errors++;
        end
        busy_line[rd_cmd_addr] = 1;
        busy_rd_id[rd_cmd_id] = 1;
        o.due  = cycle + lat(rd_lat_min, rd_lat_max);
        o.id   = rd_cmd_id;
        o.line = rd_cmd_addr;
        o.cw   = stored(rd_cmd_addr);
        rd_pend.push_back(o);
      end

      if (wr_cmd_valid) begin
        op_t o;
        writes++;
        wr_seen[wr_cmd_addr] = (wr_seen.exists(wr_cmd_addr) ? wr_seen[wr_cmd_addr] : 0) + 1;
        if (wr_held == 0) begin
          $error("dram: write command without a credit");
          errors++;
        end
        if (busy_line.exists(wr_cmd_addr)) begin
          $error("dram: write of line %h while an operation on it is outstanding", wr_cmd_addr);
          errors++;
        end
        if (busy_wr_id.exists(wr_cmd_id)) begin
          $error("dram: write id %0d already outstanding", wr_cmd_id);
          errors++;
        end
        busy_line[wr_cmd_addr] = 1;
        busy_wr_id[wr_cmd_id] = 1;
        o.due  = cycle + lat(wr_lat_min, wr_lat_max);
        o.id   = wr_cmd_id;
        o.line = wr_cmd_addr;
        o.cw   = wr_cmd_data;
        wr_pend.push_back(o);
      end

      // One read return per cycle, the oldest due first
      rd_data_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (rd_pend[i]) begin
          if (rd_pend[i].due <= cycle && (pick < 0 || rd_pend[i].due < rd_pend[pick].due)) pick = i;
        end
        if (pick >= 0) begin
          op_t o;
          cw_t cw;
          int status;
          line_t data;
          int device;
          bit marked;
          o  = rd_pend[pick];
          cw = o.cw;
          rd_pend.delete(pick);
          if (mark_valid && mark_device <= 9 && $urandom_range(99) < mark_pct) begin
            cw = device_error(cw, mark_device);
          end else if ($urandom_range(99) < ce_pct) begin
            int dev;
            dev = $urandom_range(9);
            if (!(mark_valid && mark_device <= 9 && dev == mark_device)) cw = device_error(cw, dev);
          end
          decode(cw, mark_valid, int'(mark_device), status, data, device, marked);
          if ((status == DEC_CORRECTED && !marked) || status == DEC_UE) begin
            event_t ev;
            ev.line   = o.line;
            ev.status = status;
            ev.device = device;
            events.push_back(ev);
          end
          busy_line.delete(o.line);
          busy_rd_id.delete(o.id);
          rd_data_valid <= 1'b1;
          rd_data_id    <= o.id;
          rd_data       <= cw;
        end
      end

      // One write completion per cycle
      wr_done_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (wr_pend[i]) begin
          if (wr_pend[i].due <= cycle && (pick < 0 || wr_pend[i].due < wr_pend[pick].due)) pick = i;
        end
        if (pick >= 0) begin
          op_t o;
          o = wr_pend[pick];
          wr_pend.delete(pick);
          mem[o.line] = o.cw;
          busy_line.delete(o.line);
          busy_wr_id.delete(o.id);
          wr_done_valid <= 1'b1;
          wr_done_id    <= o.id;
        end
      end
    end
  end

endmodule
