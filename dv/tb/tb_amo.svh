// ============================================================================
// tb_amo.svh : atomic requesters of the testbench
// ============================================================================

amo_exp amo_q[$];
amo_exp amo_cur;
bit     amo_shown = 0;
bit     rsp_ready_q = 0;
int     free_tags[$];
bit     tag_busy[int];

// With amo_follow_admit set the upstream presents the oldest queued request
// whose requester's admit bit is high in the cycle of presentation, so each
// requester keeps its own order. It picks just after the clock edge, from
// the admit vector of the new cycle. Otherwise requests go in queue order.
bit     amo_follow_admit = 0;
bit     amo_follow_due = 0;
int     n_follow_skipped = 0;

function automatic void amo_send(amo_exp e);
  amo_q.push_back(e);
endfunction

function automatic bit amo_idle();
  return amo_q.size() == 0 && !amo_shown;
endfunction

function automatic void amo_free_all();
  int order[1024];
  free_tags.delete();
  tag_busy.delete();
  foreach (order[i]) order[i] = i;
  order.shuffle();
  foreach (order[i]) free_tags.push_back(order[i]);
endfunction

function automatic void amo_sample();
  if (amo_shown && amo_req_ready) begin
    model.amo_requested(amo_cur);
    amo_shown = 0;
  end
  if (rsp_ready_q && amo_rsp_valid) begin
    int t = int'(amo_rsp_tag);
    model.amo_response(amo_rsp_tag, amo_rsp_data, amo_rsp_status);
    if (tag_busy.exists(t)) begin
      tag_busy.delete(t);
      if ($urandom_range(0, 1)) free_tags.push_back(t);
      else free_tags.push_front(t);
    end
  end
endfunction

function automatic int take_tag(int want);
  if (want >= 0) begin
    if (tag_busy.exists(want)) return -1;
    foreach (free_tags[i]) begin
      if (free_tags[i] == want) begin
        free_tags.delete(i);
        break;
      end
    end
    return want;
  end
  if (free_tags.size() == 0) return -1;
  return free_tags.pop_front();
endfunction

// Takes queue entry i with its tag, or returns 0 when the tag is busy
function automatic bit amo_take(int i);
  int t = take_tag(amo_q[i].tag_set ? int'(amo_q[i].tag) : -1);
  if (t < 0) return 0;
  amo_cur = amo_q[i];
  amo_q.delete(i);
  amo_cur.tag     = 10'(t);
  amo_cur.t_shown = cycle + 1;
  tag_busy[t]     = 1;
  amo_shown       = 1;
  return 1;
endfunction

function automatic void amo_present();
  amo_req_tag      <= amo_cur.tag;
  amo_req_op       <= amo_cur.op;
  amo_req_size     <= amo_cur.size;
  amo_req_addr     <= amo_cur.addr;
  amo_req_operand0 <= amo_cur.operand0;
  amo_req_operand1 <= amo_cur.operand1;
  amo_req_operand2 <= amo_cur.operand2;
  amo_req_operand3 <= amo_cur.operand3;
  amo_req_src      <= amo_cur.src;
endfunction

function automatic void amo_drive();
  if (amo_follow_admit && !amo_shown) begin
    amo_follow_due = (amo_q.size() > 0 && roll(valid_pct));
  end else if (!amo_shown && amo_q.size() > 0 && roll(valid_pct)) begin
    if (amo_take(0)) amo_present();
  end
  amo_req_valid <= amo_shown;
  rsp_ready_q = roll(rsp_ready_pct);
  amo_rsp_ready <= rsp_ready_q;
endfunction

// The pick of an upstream that follows the admit vector. A presented
// request is held until its handshake, whatever its bit does after.
always @(posedge clk) begin
  #0.2;
  if (amo_follow_due) begin
    amo_follow_due = 0;
    for (int i = 0; i < amo_q.size(); i++) begin
      if (amo_req_admit[amo_q[i].src] === 1'b1) begin
        if (amo_take(i)) begin
          amo_present();
          amo_req_valid <= 1;
        end
        break;
      end
      n_follow_skipped++;
    end
  end
end

function automatic void amo_reset();
  if (amo_shown) amo_shown = 0;
  amo_follow_due = 0;
  rsp_ready_q = 0;
  amo_free_all();
endfunction
