// ============================================================================
// tb_axi.svh : AXI4 master of the testbench
// ============================================================================

axi_burst aw_q[$];
axi_burst w_q[$];
axi_burst ar_q[$];
axi_burst aw_cur;
axi_burst ar_cur;
bit       aw_shown = 0;
bit       w_shown = 0;
bit       ar_shown = 0;
bit       bready_q = 0;
bit       rready_q = 0;
int       reads_out = 0;

// ----------------------------------------------------------------------------
// Test interface
// ----------------------------------------------------------------------------

function automatic void axi_write(axi_burst b);
  aw_q.push_back(b);
  w_q.push_back(b);
endfunction

function automatic void axi_read(axi_burst b);
  ar_q.push_back(b);
endfunction

function automatic bit axi_idle();
  return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && !aw_shown && !w_shown &&
      !ar_shown;
endfunction

function automatic int axi_reads_outstanding();
  int n = 0;
  foreach (model.r_out[id]) n += model.r_out[id].size();
  return n;
endfunction

// ----------------------------------------------------------------------------
// Handshakes seen at this edge
// ----------------------------------------------------------------------------

// Port counts for the throughput measurements
int n_ar_hs = 0;
int n_ar_stall = 0;
int n_aw_hs = 0;
int n_aw_stall = 0;
int n_w_hs = 0;
int n_w_stall = 0;
int n_r_hs = 0;
longint hs_first[4] = '{-1, -1, -1, -1};
longint hs_last[4];

function automatic void note_handshake(int channel);
  if (hs_first[channel] < 0) hs_first[channel] = cycle;
  hs_last[channel] = cycle;
endfunction

function automatic void axi_sample();
  if (ar_shown) begin
    if (axi_arready) begin
      n_ar_hs++;
      note_handshake(0);
    end
    else n_ar_stall++;
  end
  if (aw_shown) begin
    if (axi_awready) begin
      n_aw_hs++;
      note_handshake(1);
    end
    else n_aw_stall++;
  end
  if (w_shown) begin
    if (axi_wready) begin
      n_w_hs++;
      note_handshake(3);
    end
    else n_w_stall++;
  end
  if (rready_q && axi_rvalid) begin
    n_r_hs++;
    note_handshake(2);
  end
  if (aw_shown && axi_awready) begin
    model.aw_accepted(aw_cur);
    aw_shown = 0;
  end
  if (w_shown && axi_wready) begin
    w_q[0].w_sent++;
    if (w_q[0].w_sent == w_q[0].beats()) void'(w_q.pop_front());
    w_shown = 0;
  end
  if (ar_shown && axi_arready) begin
    model.ar_accepted(ar_cur);
    ar_shown = 0;
  end
  if (bready_q && axi_bvalid) model.b_response(axi_bid, axi_bresp);
  if (rready_q && axi_rvalid) model.r_beat(axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_ruser);
endfunction

// ----------------------------------------------------------------------------
// Values for the next cycle
// ----------------------------------------------------------------------------

function automatic bit roll(int pct);
  return $urandom_range(0, 99) < pct;
endfunction

function automatic void axi_drive();
  // Write address
  if (!aw_shown && aw_q.size() > 0 && model.b_out.size() < max_writes && roll(valid_pct)) begin
    aw_cur = aw_q.pop_front();
    axi_awid    <= aw_cur.id;
    axi_awaddr  <= aw_cur.addr;
    axi_awlen   <= aw_cur.len;
    axi_awsize  <= aw_cur.size;
    axi_awburst <= aw_cur.burst;
    axi_awlock  <= aw_cur.lock;
    axi_awcache <= 4'($urandom());
    axi_awprot  <= 3'($urandom());
    axi_awqos   <= 4'($urandom());
    aw_shown = 1;
  end
  axi_awvalid <= aw_shown;

  // Write data, in AW order, ahead of its address when allowed
  if (!w_shown && w_q.size() > 0 && (w_lead || w_q[0].t_addr > 0) && roll(valid_pct)) begin
    int i = w_q[0].w_sent;
    axi_wdata <= w_q[0].wdata[i];
    axi_wstrb <= w_q[0].wstrb[i];
    axi_wlast <= (i == w_q[0].beats() - 1);
    w_shown = 1;
  end
  axi_wvalid <= w_shown;

  // Read address
  if (!ar_shown && ar_q.size() > 0 && axi_reads_outstanding() < max_reads && roll(valid_pct)) begin
    ar_cur = ar_q.pop_front();
    axi_arid    <= ar_cur.id;
    axi_araddr  <= ar_cur.addr;
    axi_arlen   <= ar_cur.len;
    axi_arsize  <= ar_cur.size;
    axi_arburst <= ar_cur.burst;
    axi_arlock  <= ar_cur.lock;
    axi_arcache <= 4'($urandom());
    axi_arprot  <= 3'($urandom());
    axi_arqos   <= 4'($urandom());
    ar_shown = 1;
  end
  axi_arvalid <= ar_shown;

  // Response backpressure
  bready_q = roll(bready_pct);
  rready_q = roll(rready_pct);
  axi_bready <= bready_q;
  axi_rready <= rready_q;
endfunction

// ----------------------------------------------------------------------------
// Reset: bursts that had started are dropped, the rest are sent afterwards
// ----------------------------------------------------------------------------

function automatic void axi_reset();
  axi_burst keep[$];
  if (aw_shown) aw_cur.w_sent = -1;
  foreach (w_q[i]) if (w_q[i].w_sent > 0 || w_q[i].t_addr > 0) w_q[i].w_sent = -1;
  foreach (aw_q[i]) if (aw_q[i].w_sent == 0) keep.push_back(aw_q[i]);
  aw_q = keep;
  keep.delete();
  foreach (w_q[i]) if (w_q[i].w_sent == 0) keep.push_back(w_q[i]);
  w_q = keep;
  aw_shown = 0;
  w_shown  = 0;
  ar_shown = 0;
  bready_q = 0;
  rready_q = 0;
endfunction
