// ============================================================================
// tb_acc.svh : monitor of the tracker accept interfaces
// ============================================================================

wire          acc_valid   [2];
wire  [  2:0] acc_kind    [2];
wire  [ 33:0] acc_line_raw[2];
wire  [  5:0] acc_offset  [2];
wire  [  3:0] acc_op      [2];
wire  [  2:0] acc_size    [2];
wire  [  9:0] acc_ref     [2];
wire  [127:0] acc_operand0[2];
wire  [127:0] acc_operand1[2];
wire  [127:0] acc_operand2[2];
wire  [127:0] acc_operand3[2];
wire  [511:0] acc_wdata   [2];
wire  [ 63:0] acc_wstrb   [2];
wire  [  7:0] acc_src     [2];
wire  [  1:0] acc_class   [2];

assign acc_valid[0]    = dut.u_pipe0.acc_valid;
assign acc_kind[0]     = dut.u_pipe0.acc_kind;
assign acc_line_raw[0] = 34'(dut.u_pipe0.acc_line);
assign acc_offset[0]   = dut.u_pipe0.acc_offset;
assign acc_op[0]       = dut.u_pipe0.acc_op;
assign acc_size[0]     = dut.u_pipe0.acc_size;
assign acc_ref[0]      = 10'(dut.u_pipe0.acc_ref);
assign acc_operand0[0] = dut.u_pipe0.acc_operand0;
assign acc_operand1[0] = dut.u_pipe0.acc_operand1;
assign acc_operand2[0] = dut.u_pipe0.acc_operand2;
assign acc_operand3[0] = dut.u_pipe0.acc_operand3;
assign acc_wdata[0]    = dut.u_pipe0.acc_wdata;
assign acc_wstrb[0]    = dut.u_pipe0.acc_wstrb;
assign acc_src[0]      = dut.u_pipe0.acc_src;
assign acc_class[0]    = dut.u_pipe0.acc_class;

assign acc_valid[1]    = dut.u_pipe1.acc_valid;
assign acc_kind[1]     = dut.u_pipe1.acc_kind;
assign acc_line_raw[1] = 34'(dut.u_pipe1.acc_line);
assign acc_offset[1]   = dut.u_pipe1.acc_offset;
assign acc_op[1]       = dut.u_pipe1.acc_op;
assign acc_size[1]     = dut.u_pipe1.acc_size;
assign acc_ref[1]      = 10'(dut.u_pipe1.acc_ref);
assign acc_operand0[1] = dut.u_pipe1.acc_operand0;
assign acc_operand1[1] = dut.u_pipe1.acc_operand1;
assign acc_operand2[1] = dut.u_pipe1.acc_operand2;
assign acc_operand3[1] = dut.u_pipe1.acc_operand3;
assign acc_wdata[1]    = dut.u_pipe1.acc_wdata;
assign acc_wstrb[1]    = dut.u_pipe1.acc_wstrb;
assign acc_src[1]      = dut.u_pipe1.acc_src;
assign acc_class[1]    = dut.u_pipe1.acc_class;

// First acceptance of each line, for hold times
longint acc_first[bit [33:0]];

// Kinds accepted for a line since its last read command, and those that led
// to its latest read command, for the source of an error event. Requests
// that wait out a write-back lead to the read after it.
bit [4:0] acc_kinds[bit [33:0]];
bit [4:0] read_kinds[bit [33:0]];

// acc_line is the subchannel line address, addr[39:7]
function automatic bit [33:0] acc_chan_line(int pipe);
  return {acc_line_raw[pipe][32:0], pipe[0]};
endfunction

function automatic void acc_sample();
  for (int p = 0; p < 2; p++) begin
    if (acc_valid[p] === 1'b1) begin
      bit [33:0] l = acc_chan_line(p);
      if (!acc_first.exists(l)) acc_first[l] = cycle;
      if (acc_kind[p] <= 4) acc_kinds[l] = (acc_kinds.exists(l) ? acc_kinds[l] : 5'd0) | (5'd1 << acc_kind[p]);
      if (acc_kind[p] == 3'(KIND_SCRUB)) walk_accepted(l);
      model.accept(p, int'(acc_kind[p]), acc_chan_line(p), acc_offset[p], acc_op[p], acc_size[p],
                   acc_ref[p], acc_operand0[p], acc_operand1[p], acc_operand2[p], acc_operand3[p],
                   acc_wdata[p], acc_wstrb[p], acc_src[p], acc_class[p]);
    end else if (acc_valid[p] !== 1'b0) begin
      fail($sformatf("pipe %0d acc_valid is %b", p, acc_valid[p]));
    end
  end
endfunction
