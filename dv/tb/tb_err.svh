// ============================================================================
// tb_err.svh : error events of both pipelines against the fills
// ============================================================================

typedef struct {
  bit [33:0] line;
  int        status;
  int        device;
} err_event_t;

err_event_t err_expected[2][$];
int         n_err_events = 0;

wire        err_valid [2];
wire [32:0] err_line  [2];
wire [ 1:0] err_status[2];
wire [ 3:0] err_device[2];
wire        err_patrol[2];

assign err_valid[0]  = dut.u_pipe0.err_valid;
assign err_line[0]   = dut.u_pipe0.err_line;
assign err_status[0] = dut.u_pipe0.err_status;
assign err_device[0] = dut.u_pipe0.err_device;
assign err_patrol[0] = dut.u_pipe0.err_patrol;
assign err_valid[1]  = dut.u_pipe1.err_valid;
assign err_line[1]   = dut.u_pipe1.err_line;
assign err_status[1] = dut.u_pipe1.err_status;
assign err_device[1] = dut.u_pipe1.err_device;
assign err_patrol[1] = dut.u_pipe1.err_patrol;

// A fill delivered to the engine, decoded as the engine will see it
function automatic void err_fill(int sub, bit [33:0] line, cw_t cw);
  int         status;
  int         device;
  bit         marked;
  line_t      data;
  err_event_t e;
  decode(cw, mark_on(sub), mark_dev[sub], status, data, device, marked);
  if (!((status == DEC_CORRECTED && !marked) || status == DEC_UE)) return;
  e.line   = line;
  e.status = status;
  e.device = device;
  err_expected[sub].push_back(e);
endfunction

function automatic void err_sample();
  for (int p = 0; p < 2; p++) begin
    if (err_valid[p] === 1'b1) begin
      err_event_t e;
      n_err_events++;
      if (err_expected[p].size() == 0) begin
        fail($sformatf("pipe %0d error event for line %h status %0d with no such fill", p,
                       {err_line[p], p[0]}, err_status[p]));
        continue;
      end
      e = err_expected[p].pop_front();
      if ({err_line[p], p[0]} != e.line || int'(err_status[p]) != e.status ||
          (e.status == DEC_CORRECTED && int'(err_device[p]) != e.device) || err_patrol[p])
        fail($sformatf("pipe %0d error event line %h status %0d device %0d patrol %0d, expected line %h status %0d device %0d",
                       p, {err_line[p], p[0]}, err_status[p], err_device[p], err_patrol[p],
                       e.line, e.status, e.device));
    end else if (err_valid[p] !== 1'b0) begin
      fail($sformatf("pipe %0d err_valid is %b", p, err_valid[p]));
    end
  end
endfunction

function automatic void err_final();
  for (int p = 0; p < 2; p++) begin
    if (err_expected[p].size() > 0)
      fail($sformatf("pipe %0d: %0d error events expected but never seen, first line %h", p,
                     err_expected[p].size(), err_expected[p][0].line));
  end
endfunction
