// ============================================================================
// tb_sched.svh : scheduler ports of both subchannels
// ============================================================================

longint rd_data_cycle[bit [33:0]];
longint rd_cmd_cycle[bit [33:0]];
longint wr_cmd_cycle[bit [33:0]];
int     wr_cmd_count[bit [33:0]];
int     rd_cmd_count[bit [33:0]];
cw_t    wr_cmd_data_last[bit [33:0]];

function automatic void sched_sample();
  for (int s = 0; s < 2; s++) begin
    if (sch_rd_cmd_valid[s]) begin
      bit [33:0] l = {sch_rd_cmd_addr[s], s[0]};
      rd_cmd_cycle[l] = cycle;
      read_kinds[l] = acc_kinds.exists(l) ? acc_kinds[l] : 5'd0;
      acc_kinds.delete(l);
      if (rd_cmd_count.exists(l)) rd_cmd_count[l]++;
      else rd_cmd_count[l] = 1;
      sched[s].command(0, sch_rd_cmd_addr[s], sch_rd_cmd_id[s], '0);
    end
    if (sch_wr_cmd_valid[s]) begin
      bit [33:0] l = {sch_wr_cmd_addr[s], s[0]};
      wr_cmd_cycle[l] = cycle;
      wr_cmd_data_last[l] = sch_wr_cmd_data[s];
      if (wr_cmd_count.exists(l)) wr_cmd_count[l]++;
      else wr_cmd_count[l] = 1;
      sched[s].command(1, sch_wr_cmd_addr[s], sch_wr_cmd_id[s], sch_wr_cmd_data[s]);
    end
  end
endfunction

function automatic void sched_drive();
  for (int s = 0; s < 2; s++) begin
    sched[s].step();
    sch_rd_credit[s]     <= sched[s].o_rd_credit;
    sch_wr_credit[s]     <= sched[s].o_wr_credit;
    sch_rd_data_valid[s] <= sched[s].o_rd_valid;
    sch_rd_data_id[s]    <= sched[s].o_rd_id;
    sch_rd_data[s]       <= sched[s].o_rd_valid ? sched[s].o_rd_data : 640'($urandom());
    sch_wr_done_valid[s] <= sched[s].o_wr_done;
    sch_wr_done_id[s]    <= sched[s].o_wr_id;
    if (sched[s].o_rd_valid) begin
      rd_data_cycle[sched[s].last_rd_line] = cycle + 1;
      err_fill(s, sched[s].last_rd_line, sched[s].o_rd_data);
    end
  end
endfunction
