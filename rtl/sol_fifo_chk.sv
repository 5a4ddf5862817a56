// Assertions of sol_fifo.
// Checkers sample rst_n in disable iff, which the flops use asynchronously.
// verilator lint_off SYNCASYNCNET
module sol_fifo_chk #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FLAGS AND COUNT
  a_count_max :
  assert property (count <= COUNT_W'(DEPTH));

  a_no_push_full :
  assert property (count == COUNT_W'(DEPTH) |-> !in_ready);

  a_no_pop_empty :
  assert property (count == '0 |-> !out_valid);

  a_flags_known :
  assert property (!$isunknown({in_ready, out_valid}));

  a_count_step :
  assert property (1'b1 |=> count == $past(count_next));

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // DATA ORDER
  // A reference queue of the pushed words, compared at every pop.
  logic [WIDTH-1:0] expected_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (expected_q.size() != 0 && out_data == expected_q[0])
        else $error("sol_fifo pop out of order");
        if (expected_q.size() != 0) begin
          void'(expected_q.pop_front());
        end
      end
      if (push) begin
        expected_q.push_back(in_data);
      end
    end
  end

endmodule

bind sol_fifo sol_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_sol_fifo_chk (.*);

// verilator lint_on SYNCASYNCNET
