// ============================================================================
// tb_err.svh : error events of both pipelines against the fills
// ============================================================================

typedef struct {
  bit [33:0] line;
  int        status;
  int        device;
  bit        optional;
  bit        may_patrol;
  bit        may_demand;
} err_event_t;

err_event_t err_expected[2][$];
int         n_err_events = 0;

// A fill near a mark change may be decoded with either mark: the pending
// value while the register write is under way, the old one just after it
longint     mark_changed_at[2] = '{-1000, -1000};
bit         mark_alt_valid[2] = '{0, 0};
int         mark_alt_dev[2] = '{0, 0};
localparam int MARK_WINDOW = 8;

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

// The event a fill gives under one mark setting, if any
function automatic bit err_of_fill(bit [33:0] line, cw_t cw, bit mark_v, int mark_d,
                                   output err_event_t e);
  int    status;
  int    device;
  bit    marked;
  line_t data;
  ecc_calls::decode_line(cw, mark_v && mark_d <= 9, mark_d, status, data, device, marked);
  e.line     = line;
  e.status   = status;
  e.device   = device;
  e.optional = 0;

  // The source is patrol when a scrub led to the read. Which request led to
  // it is not seen, so any kind accepted since the line's previous read
  // command may have.
  if (read_kinds.exists(line) && read_kinds[line] != 0) begin
    e.may_patrol = read_kinds[line][KIND_SCRUB];
    e.may_demand = (read_kinds[line] & ~(5'd1 << KIND_SCRUB)) != 0;
  end else begin
    e.may_patrol = 1;
    e.may_demand = 1;
  end
  return (status == DEC_CORRECTED && !marked) || status == DEC_UE;
endfunction

// A fill delivered to the engine, decoded as the engine will see it
function automatic void err_fill(int sub, bit [33:0] line, cw_t cw);
  err_event_t e_now;
  err_event_t e_old;
  bit         has_now = err_of_fill(line, cw, mark_valid[sub], mark_dev[sub], e_now);
  bit         has_old;
  if (cycle - mark_changed_at[sub] > MARK_WINDOW) begin
    if (has_now) err_expected[sub].push_back(e_now);
    return;
  end
  has_old = err_of_fill(line, cw, mark_alt_valid[sub], mark_alt_dev[sub], e_old);
  if (has_now && has_old && e_now.status == e_old.status && e_now.device == e_old.device) begin
    err_expected[sub].push_back(e_now);
    return;
  end
  e_now.optional = 1;
  e_old.optional = 1;
  if (has_now) err_expected[sub].push_back(e_now);
  if (has_old) err_expected[sub].push_back(e_old);
endfunction

function automatic bit err_matches(int p, err_event_t e);
  return {err_line[p], p[0]} == e.line && int'(err_status[p]) == e.status &&
      (e.status != DEC_CORRECTED || int'(err_device[p]) == e.device);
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
      // Events that were only possible under the other mark may be skipped
      while (err_expected[p].size() > 1 && err_expected[p][0].optional &&
             !err_matches(p, err_expected[p][0]))
        void'(err_expected[p].pop_front());
      e = err_expected[p].pop_front();
      if (e.optional && !err_matches(p, e)) begin
        fail($sformatf("pipe %0d error event line %h status %0d device %0d matches no fill near the mark change",
                       p, {err_line[p], p[0]}, err_status[p], err_device[p]));
        continue;
      end
      if ({err_line[p], p[0]} != e.line || int'(err_status[p]) != e.status ||
          (e.status == DEC_CORRECTED && int'(err_device[p]) != e.device) ||
          (err_patrol[p] ? !e.may_patrol : !e.may_demand))
        fail($sformatf("pipe %0d error event line %h status %0d device %0d patrol %0d, expected line %h status %0d device %0d patrol %s",
                       p, {err_line[p], p[0]}, err_status[p], err_device[p], err_patrol[p],
                       e.line, e.status, e.device,
                       e.may_patrol ? (e.may_demand ? "either" : "1") : "0"));
    end else if (err_valid[p] !== 1'b0) begin
      fail($sformatf("pipe %0d err_valid is %b", p, err_valid[p]));
    end
  end
endfunction

function automatic void err_final();
  for (int p = 0; p < 2; p++) begin
    err_event_t keep[$];
    for (int i = 0; i < err_expected[p].size(); i++)
      if (!err_expected[p][i].optional) keep.push_back(err_expected[p][i]);
    err_expected[p] = keep;
    if (err_expected[p].size() > 0)
      fail($sformatf("pipe %0d: %0d error events expected but never seen, first line %h", p,
                     err_expected[p].size(), err_expected[p][0].line));
  end
endfunction
