// ============================================================================
// tb_err.svh : error events of both pipelines against the fills
// ============================================================================

typedef struct {
  bit [33:0] line;
  int        status;
  int        device;
  bit        x8;
  int        fill;
  bit        optional;
  bit        may_patrol;
  bit        may_demand;
} err_event_t;

err_event_t err_expected[2][$];
int         n_err_events = 0;
int         n_err_fills = 0;

// A fill near a mark change may be decoded with either mark: the pending
// value while the register write is under way, the old one just after it
longint     mark_changed_at[2] = '{-1000, -1000};
bit         mark_alt_valid[2] = '{0, 0};
int         mark_alt_dev[2] = '{0, 0};
localparam int MARK_WINDOW = 8;

// The same for MODE.ECC_X8, whose old and new values are in the model package
localparam int ECC_MODE_WINDOW = 8;

wire        err_valid [2];
wire [32:0] err_line  [2];
wire [ 1:0] err_status[2];
wire [ 3:0] err_device[2];
wire        err_patrol[2];
wire        err_x8    [2];

assign err_valid[0]  = dut.u_pipe0.err_valid;
assign err_line[0]   = dut.u_pipe0.err_line;
assign err_status[0] = dut.u_pipe0.err_status;
assign err_device[0] = dut.u_pipe0.err_device;
assign err_patrol[0] = dut.u_pipe0.err_patrol;
assign err_x8[0]     = dut.u_pipe0.err_x8;
assign err_valid[1]  = dut.u_pipe1.err_valid;
assign err_line[1]   = dut.u_pipe1.err_line;
assign err_status[1] = dut.u_pipe1.err_status;
assign err_device[1] = dut.u_pipe1.err_device;
assign err_patrol[1] = dut.u_pipe1.err_patrol;
assign err_x8[1]     = dut.u_pipe1.err_x8;

// The event a fill gives under one mark and mode setting, if any
function automatic bit err_of_fill(bit [33:0] line, cw_t cw, bit mark_v, int mark_d, bit x8,
                                   output err_event_t e);
  int    status;
  int    device;
  bit    marked;
  line_t data;
  ecc_calls::decode_line_mode(cw, x8, mark_v && mark_d <= 9, mark_d, status, data, device,
                              marked);
  e.line     = line;
  e.status   = status;
  e.device   = device;
  e.x8       = x8;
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

function automatic bit err_same(err_event_t a, err_event_t b);
  return a.status == b.status && a.x8 == b.x8 && (a.status != DEC_CORRECTED || a.device == b.device);
endfunction

// A fill delivered to the engine, decoded as the engine will see it. Near a
// mark or mode change every setting the fill may meet is tried, and when
// they disagree each event found is only optional.
function automatic void err_fill(int sub, bit [33:0] line, cw_t cw);
  bit         mark_near = cycle - mark_changed_at[sub] <= MARK_WINDOW;
  bit         mode_near = cycle - ecc_x8_changed_at <= ECC_MODE_WINDOW;
  err_event_t found[$];
  bit         agree = 1;
  n_err_fills++;
  for (int m = 0; m < (mark_near ? 2 : 1); m++) begin
    for (int x = 0; x < (mode_near ? 2 : 1); x++) begin
      err_event_t e;
      bit         has = err_of_fill(line, cw, m ? mark_alt_valid[sub] : mark_valid[sub],
                                    m ? mark_alt_dev[sub] : mark_dev[sub],
                                    x ? ecc_x8_alt : ecc_x8, e);
      if (!has) begin
        agree = 0;
        continue;
      end
      if (found.size() > 0 && !err_same(found[0], e)) agree = 0;
      foreach (found[i]) if (err_same(found[i], e)) has = 0;
      if (has) found.push_back(e);
    end
  end
  foreach (found[i]) begin
    found[i].fill     = n_err_fills;
    found[i].optional = !agree;
    err_expected[sub].push_back(found[i]);
    note($sformatf("fill of line %h expects event status %0d device %0d x8 %0d%s", line,
                   found[i].status, found[i].device, found[i].x8,
                   found[i].optional ? ", optional" : ""));
  end
endfunction

function automatic bit err_matches(int p, err_event_t e);
  return {err_line[p], p[0]} == e.line && int'(err_status[p]) == e.status &&
      err_x8[p] === e.x8 && (e.status != DEC_CORRECTED || int'(err_device[p]) == e.device);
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

      // The other outcomes of the same fill are gone with it. Left in place,
      // one could match a later fill of the line.
      while (err_expected[p].size() > 0 && err_expected[p][0].fill == e.fill)
        void'(err_expected[p].pop_front());
      if (e.optional && !err_matches(p, e)) begin
        fail($sformatf("pipe %0d error event line %h status %0d device %0d x8 %b matches no fill near the mark or mode change",
                       p, {err_line[p], p[0]}, err_status[p], err_device[p], err_x8[p]));
        continue;
      end
      if (!err_matches(p, e) || (err_patrol[p] ? !e.may_patrol : !e.may_demand))
        fail($sformatf("pipe %0d error event line %h status %0d device %0d x8 %b patrol %0d, expected line %h status %0d device %0d x8 %0d patrol %s",
                       p, {err_line[p], p[0]}, err_status[p], err_device[p], err_x8[p],
                       err_patrol[p], e.line, e.status, e.device, e.x8,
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
