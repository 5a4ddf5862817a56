// Bound checks of the register port handshakes, hit-bit operations, counter commands and settled state.
module sol_csr_chk
  import sol_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  s_axil_awvalid,
  input logic                  s_axil_awready,
  input logic                  s_axil_wvalid,
  input logic                  s_axil_wready,
  input logic                  s_axil_bvalid,
  input logic                  s_axil_bready,
  input logic [1:0]            s_axil_bresp,
  input logic                  s_axil_arvalid,
  input logic                  s_axil_arready,
  input logic                  s_axil_rvalid,
  input logic                  s_axil_rready,
  input logic [31:0]           s_axil_rdata,
  input logic [1:0]            s_axil_rresp,
  input hit_op_t               writer_csr_hit_op,
  input logic                  csr_stats_req_valid,
  input stats_req_t            csr_stats_req,
  input logic                  stats_csr_resp_valid,
  input stats_resp_t           stats_csr_resp,
  input stats_inject_t         csr_stats_inject,
  input logic                  cnt_busy_q,
  input logic                  irq,
  input logic                  writer_init_done,
  input logic                  cmd_csr_busy,
  input logic [NUM_TABLES-1:0] cmd_csr_table_managed,
  input logic [NUM_TABLES-1:0] cmd_csr_table_frozen,
  input bank_map_t             bankmap_csr_map,
  input logic [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,
  input bank_map_t             settled_map_q,
  input logic [NUM_BANKS-1:0][ROW_IDX_W:0] settled_count_q,
  input logic [NUM_TABLES-1:0] settled_managed_q,
  input logic [NUM_TABLES-1:0] settled_frozen_q
);

  // HANDSHAKES
  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
    $stable(s_axil_rresp));

  a_aw_w_together: assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awready == s_axil_wready);

  a_ready_needs_valid: assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_awready |-> s_axil_awvalid && s_axil_wvalid) and (s_axil_arready |-> s_axil_arvalid));

  // One access at a time
  a_no_overlap: assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_awready || s_axil_arready) |-> !s_axil_bvalid && !s_axil_rvalid);

  a_not_both: assert property (@(posedge clk) disable iff (!rst_n)
    !(s_axil_awready && s_axil_arready));

  a_resp_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({s_axil_bvalid, s_axil_rvalid, irq}));

  // COUNTER COMMANDS
  a_cnt_req_idle: assert property (@(posedge clk) disable iff (!rst_n)
    csr_stats_req_valid |-> !cnt_busy_q ##1 cnt_busy_q && !csr_stats_req_valid);

  a_cnt_req_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
    csr_stats_req_valid |-> !(csr_stats_req.clear && csr_stats_req.clear_kind));

  // The counter unit answers each request once
  a_cnt_resp_busy: assert property (@(posedge clk) disable iff (!rst_n)
    stats_csr_resp_valid |-> cnt_busy_q);

  // A clear of the kind and a failed read return no counts
  logic kind_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_clear_q <= 1'b0;
    end else if (csr_stats_req_valid) begin
      kind_clear_q <= csr_stats_req.clear_kind;
    end
  end

  a_cnt_no_counts: assert property (@(posedge clk) disable iff (!rst_n)
    stats_csr_resp_valid && (stats_csr_resp.error || kind_clear_q) |->
    stats_csr_resp.pkts == '0 && stats_csr_resp.bytes == '0);

  a_cnt_flips: assert property (@(posedge clk) disable iff (!rst_n)
    csr_stats_inject.flips != 2'd3);

  a_cnt_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({csr_stats_req_valid, stats_csr_resp_valid}));

  // HIT OPERATIONS
  a_merge_distinct: assert property (@(posedge clk) disable iff (!rst_n)
    writer_csr_hit_op.op == HIT_MERGE |-> writer_csr_hit_op.src != writer_csr_hit_op.dst);

  // SETTLED STATE
  // The live map and modes move only at an edge that closes a cycle with
  // STATUS[1] set. A move at the rise or while idle is a late effect of the
  // command before, and at the rise of a back-to-back command the copies
  // would keep the stale state.
  a_map_change: assert property (@(posedge clk) disable iff (!rst_n)
    $changed(bankmap_csr_map) |-> $past(cmd_csr_busy));

  a_modes_change: assert property (@(posedge clk) disable iff (!rst_n)
    $changed({cmd_csr_table_frozen, cmd_csr_table_managed}) |-> $past(cmd_csr_busy));

  // A SLOT_WRITE moves a count at the ninth edge after the rise at the
  // earliest. Two edges finish its decode, one dispatches it, and the writer
  // takes six (capture, data, decode, commit, count enable and count). Only
  // eight busy cycles are required, so that a path one cycle shorter still
  // passes.
  localparam int COUNT_BUSY_CYCLES = 8;

  logic [COUNT_BUSY_CYCLES-1:0] busy_history_q;  // bit k holds STATUS[1] of k+1 cycles ago

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_history_q <= '0;
    end else begin
      busy_history_q <= {busy_history_q[COUNT_BUSY_CYCLES-2:0], cmd_csr_busy};
    end
  end

  a_count_change: assert property (@(posedge clk) disable iff (!rst_n)
    $changed(writer_valid_count) |-> &busy_history_q);

  // Counts held through initialization
  a_count_init: assert property (@(posedge clk) disable iff (!rst_n)
    !writer_init_done |-> writer_valid_count == '0);

  // The copies are checked from the edge before, so that no attempt spans a
  // reset assertion, which the simulator does not cancel. The rst_n term
  // leaves out the first edge after reset, where the copies still hold their
  // reset values.
  a_settled_hold: assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n && cmd_csr_busy) |->
    $stable({settled_map_q, settled_count_q, settled_frozen_q, settled_managed_q}));

  a_settled_load: assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n && !cmd_csr_busy) |->
    {settled_map_q, settled_count_q, settled_frozen_q, settled_managed_q} ==
    $past({bankmap_csr_map, writer_valid_count, cmd_csr_table_frozen, cmd_csr_table_managed}));

endmodule

bind sol_csr sol_csr_chk u_sol_csr_chk (.*);
