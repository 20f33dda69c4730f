// ============================================================================
// tb_tests_stamps.svh : cycle stamps compared between simulators
// ============================================================================

// Lines, IDs, tags and latencies are fixed and no draw of the random stream
// decides a cycle, so every simulator must print the same stamps. The
// coverage target compares them with those of the simulator.

localparam bit [39:0] STAMP_LINE0 = 40'h12_3456_7800;
localparam bit [39:0] STAMP_LINE1 = 40'h12_3456_7840;

function automatic void stamp(string what);
  $display("STAMP %0d %s", cycle, what);
endfunction

function automatic amo_exp stamp_amo(bit [9:0] tag, bit [39:0] addr, int value);
  amo_exp e = amo_op(OP_ADD, 3, addr, 128'(value));
  e.tag     = tag;
  e.tag_set = 1;
  return e;
endfunction

task automatic t_cycle_stamps();
  bit [31:0] data;
  bit        err;
  amo_exp    first;
  amo_exp    second;
  axi_burst  write;
  axi_burst  read;
  set_fixed_latency(40, 30);
  stamp("start");

  // Register accesses driven by the test
  set_wb_delay(16);
  stamp("write-back delay set");
  apb_read(REG_ID, data, err);
  stamp($sformatf("ID %h PSLVERR %b", data, err));

  // A fill, then a hit after a few idle cycles
  first = stamp_amo(10'd1, STAMP_LINE0 + 40'd8, 5);
  amo_send(first);
  wait_amo(first);
  stamp($sformatf("add requested %0d answered %0d", first.t_req, first.t_rsp));
  wait_cycles(3);
  second = stamp_amo(10'd2, STAMP_LINE0 + 40'd16, 7);
  amo_send(second);
  wait_amo(second);
  stamp($sformatf("add requested %0d answered %0d", second.t_req, second.t_rsp));

  // A partial write and a read of the other pipeline
  write = gen.write_burst(8'd3, STAMP_LINE1 + 40'd4, 0, 2, BURST_INCR);
  axi_write(write);
  wait_burst(write);
  stamp($sformatf("write done %0d", write.t_done));
  read = gen.read_burst(8'd4, STAMP_LINE1, 0, 6, BURST_INCR);
  axi_read(read);
  wait_burst(read);
  stamp($sformatf("read done %0d", read.t_done));

  // A port read by the test in the cycle after a register write
  apb_write(REG_IRQ_ENABLE, 32'h1);
  wait_cycles(1);
  stamp($sformatf("irq %b", irq_seen));

  finish_test();
  stamp("drained");
endtask
