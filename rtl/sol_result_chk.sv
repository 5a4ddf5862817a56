// Assertions of sol_result.
// Checkers sample rst_n in disable iff, which the flops use asynchronously.
// verilator lint_off SYNCASYNCNET
module sol_result_chk
  import sol_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  meta_valid_q5,
    input logic                  m_axis_res_tvalid,
    input logic [     RES_W-1:0] m_axis_res_tdata,
    input logic [NUM_TABLES-1:0] result_csr_lookup_q11,
    input logic [NUM_TABLES-1:0] result_csr_hit_q11
);

  localparam int DISTANCE = LOOKUP_LATENCY - STG_BANK_KEY;

  result_t result;
  logic [DISTANCE-1:0] expected_valid_q;
  logic unused_tag;

  assign result = m_axis_res_tdata;
  assign unused_tag = ^result.tag;

  // LATENCY
  // Stage-5 valids counted through the checker's own delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
    end else begin
      expected_valid_q <= {expected_valid_q[DISTANCE-2:0], meta_valid_q5};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_fixed_latency :
  assert property (m_axis_res_tvalid == expected_valid_q[DISTANCE-1]);

  // RESULT CONTENTS
  a_tvalid_known :
  assert property (!$isunknown(m_axis_res_tvalid));

  a_tdata_known :
  assert property (m_axis_res_tvalid |-> !$isunknown(m_axis_res_tdata));

  a_route_error :
  assert property (m_axis_res_tvalid && result.route_error |-> result.route_hit && result.next_hop == '0);

  a_acl_error :
  assert property (m_axis_res_tvalid && result.acl_error |-> result.acl_hit && result.action == '0);

  // COUNTER EVENTS
  a_hit_is_lookup :
  assert property ((result_csr_hit_q11 & ~result_csr_lookup_q11) == '0);

  a_events_known :
  assert property (!$isunknown({result_csr_lookup_q11, result_csr_hit_q11}));

endmodule

bind sol_result sol_result_chk u_sol_result_chk (
    .*,
    .meta_valid_q5(keybld_result_meta_q5.valid)
);

// verilator lint_on SYNCASYNCNET
