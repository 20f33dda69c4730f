// ============================================================================
// snd_fifo_harness.sv : one FIFO shape with its own driver and model
// ============================================================================

module snd_fifo_harness #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  int   phase,
    output int   errors,
    output int   pushes,
    output int   full_cycles
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  snd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic [WIDTH-1:0] model[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 5) begin
      $display("ERROR depth %0d at %0t: %s", DEPTH, $time, what);
    end
  endtask

  // Push and pop odds in percent for each phase: fill, drain, mixed
  function automatic int push_odds(int p);
    return (p == 0) ? 90 : (p == 1) ? 10 : 50;
  endfunction

  function automatic int pop_odds(int p);
    return (p == 0) ? 20 : (p == 1) ? 90 : 50;
  endfunction

  initial begin
    errors      = 0;
    pushes      = 0;
    full_cycles = 0;
    in_valid    = 1'b0;
    out_ready   = 1'b0;
    in_data     = '0;
  end

  // Drive away from the clock edge
  always @(negedge clk) begin
    in_valid  <= rst_n && (($urandom % 100) < push_odds(phase));
    out_ready <= ($urandom % 100) < pop_odds(phase);
    in_data   <= WIDTH'($urandom);
  end

  // Check the outputs before the edge, then update the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (in_ready !== (model.size() < DEPTH)) fail($sformatf("in_ready %b with %0d held", in_ready, model.size()));
      if (out_valid !== (model.size() != 0)) fail($sformatf("out_valid %b with %0d held", out_valid, model.size()));
      if (count !== CNT_W'(model.size())) fail($sformatf("count %0d with %0d held", count, model.size()));
      if (model.size() == DEPTH) full_cycles++;
      if (out_valid && out_ready && model.size() != 0) begin
        if (out_data !== model[0]) fail($sformatf("popped %h, expected %h", out_data, model[0]));
        void'(model.pop_front());
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end
  end

endmodule
