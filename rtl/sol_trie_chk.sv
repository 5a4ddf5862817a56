// Assertions of the route trie on its command port, stack and node store.
module sol_trie_chk
  import sol_pkg::*;
#(
    parameter int DEPTH_W = 8,
    parameter int NODE_COUNT_W = NODE_W + 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       cao_trie_cmd_valid,
    input logic                                       trie_cao_cmd_ready,
    input trie_cmd_t                                  cao_trie_cmd,
    input logic                                       trie_cao_resp_valid,
    input logic                                       trie_cao_visit_valid,
    input logic                                       cao_trie_edit_valid,
    input logic                                       trie_cao_edit_take,
    input logic                                       cao_trie_renumber_valid,
    input renumber_t                                  cao_trie_renumber,
    input logic                                       trie_cao_renumber_busy,
    input chain_len_t [        1:0]                   trie_cao_root_wt,
    input logic       [        1:0]                   root_valid_q,
    input logic       [DEPTH_W-1:0]                   depth_q,
    input logic       [        1:0][NODE_COUNT_W-1:0] live_nodes_q,
    input node_id_t                                   bump_q,
    input logic                                       free_valid_q,
    input logic                                       free_push,
    input logic                                       alloc_take,
    input logic                                       ram_en,
    input logic                                       ram_we,
    input node_id_t                                   ram_addr
    // verilator lint_on UNUSEDSIGNAL
);

  logic     out_of_reset_q;
  logic     open_q;
  trie_op_e open_op_q;
  logic     command_accept;

  assign command_accept = cao_trie_cmd_valid && trie_cao_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_op_q <= TRIE_DESCEND;
    end else if (command_accept) begin
      open_q <= 1'b1;
      open_op_q <= cao_trie_cmd.op;
    end else if (trie_cao_resp_valid) begin
      open_q <= 1'b0;
    end
  end

  // Free list length from its pushes and pops, and the tables dropped by
  // the last renumber
  logic [NODE_COUNT_W-1:0]                   free_count_q;
  logic [             1:0]                   dropping_q;
  logic                                      busy_last_q;
  logic [             1:0][NODE_COUNT_W-1:0] live_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
      dropping_q   <= '0;
      busy_last_q  <= 1'b0;
      live_last_q  <= '0;
    end else begin
      busy_last_q <= trie_cao_renumber_busy;
      live_last_q <= live_nodes_q;
      free_count_q <= free_count_q + NODE_COUNT_W'(free_push)
          - NODE_COUNT_W'(alloc_take && free_valid_q);
      if (cao_trie_renumber_valid) begin
        dropping_q <= cao_trie_renumber.drop;
      end
    end
  end

  // Set at the first clock edge; a checker variable, so a start value is fine
  bit ticked_q;
  initial ticked_q = 1'b0;
  always @(posedge clk) ticked_q <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!out_of_reset_q || !ticked_q);

  // COMMANDS
  a_handshake_known :
  assert property (!$isunknown(
      {cao_trie_cmd_valid, trie_cao_cmd_ready, trie_cao_resp_valid, trie_cao_visit_valid}
  ));

  // The answer leaves in the first idle cycle.
  a_ready_idle :
  assert property (trie_cao_cmd_ready |-> !open_q || trie_cao_resp_valid);

  a_resp_requested :
  assert property (trie_cao_resp_valid |-> open_q);

  a_visit_in_descent :
  assert property (trie_cao_visit_valid |-> open_q && open_op_q != TRIE_READ);

  a_cmd_known :
  assert property (cao_trie_cmd_valid |-> !$isunknown(cao_trie_cmd));

  a_key_masked :
  assert property (cao_trie_cmd_valid && !cao_trie_cmd.by_node && cao_trie_cmd.op != TRIE_READ
      |-> (cao_trie_cmd.key & ({ROUTE_TRIE_W{1'b1}} >> cao_trie_cmd.len)) == '0
      && cao_trie_cmd.len <= TRIE_LEN_W'(ROUTE_TRIE_W));

  a_edit_offered :
  assert property (trie_cao_edit_take |-> cao_trie_edit_valid);

  // STORE
  a_stack_depth :
  assert property (depth_q <= DEPTH_W'(TRIE_DEPTH));

  a_nodes_in_store :
  assert property (int'(live_nodes_q[0]) + int'(live_nodes_q[1]) <= NUM_NODES);

  // The bump pointer moves only when the free list is empty, so it is the
  // most nodes ever live.
  a_nodes_below_bump :
  assert property (int'(live_nodes_q[0]) + int'(live_nodes_q[1]) <= int'(bump_q));

  // Every node below the bump pointer is live in one table or on the free list.
  a_free_list_count :
  assert property (int'(free_count_q) + int'(live_nodes_q[0]) + int'(live_nodes_q[1]) == int'(bump_q));

  a_free_list_valid :
  assert property (free_valid_q == (free_count_q != '0));

  // RENUMBER
  a_renumber_idle :
  assert property (cao_trie_renumber_valid |-> !open_q && !cao_trie_cmd_valid);

  a_renumber_busy :
  assert property (cao_trie_renumber_valid |=> trie_cao_renumber_busy);

  a_busy_not_ready :
  assert property (trie_cao_renumber_busy |-> !trie_cao_cmd_ready && !open_q);

  // The scan touches only nodes that were ever handed out.
  a_scan_below_bump :
  assert property (trie_cao_renumber_busy && ram_en |-> ram_addr < bump_q);

  // DROP
  a_drop_alone :
  assert property (cao_trie_renumber_valid |-> (cao_trie_renumber.drop & cao_trie_renumber.en) == '0);

  a_drop_root :
  assert property (cao_trie_renumber_valid |=> (!dropping_q[0] || !root_valid_q[0]
      && trie_cao_root_wt[0] == '0) && (!dropping_q[1] || !root_valid_q[1]
      && trie_cao_root_wt[1] == '0));

  // The scan frees nodes of dropped tables only, and every one of them.
  a_drop_scan_counts :
  assert property (busy_last_q |-> (dropping_q[0] || live_nodes_q[0] == live_last_q[0])
      && (dropping_q[1] || live_nodes_q[1] == live_last_q[1])
      && live_nodes_q[0] <= live_last_q[0] && live_nodes_q[1] <= live_last_q[1]);

  a_drop_freed :
  assert property (busy_last_q && !trie_cao_renumber_busy
      |-> (!dropping_q[0] || live_nodes_q[0] == '0) && (!dropping_q[1] || live_nodes_q[1] == '0));

endmodule

bind sol_trie sol_trie_chk #(
    .DEPTH_W(DEPTH_W),
    .NODE_COUNT_W(NODE_COUNT_W)
) u_trie_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cao_trie_cmd_valid     (cao_trie_cmd_valid),
    .trie_cao_cmd_ready     (trie_cao_cmd_ready),
    .cao_trie_cmd           (cao_trie_cmd),
    .trie_cao_resp_valid    (trie_cao_resp_valid),
    .trie_cao_visit_valid   (trie_cao_visit_valid),
    .cao_trie_edit_valid    (cao_trie_edit_valid),
    .trie_cao_edit_take     (trie_cao_edit_take),
    .cao_trie_renumber_valid(cao_trie_renumber_valid),
    .cao_trie_renumber      (cao_trie_renumber),
    .trie_cao_renumber_busy (trie_cao_renumber_busy),
    .trie_cao_root_wt       (trie_cao_root_wt),
    .root_valid_q           (root_valid_q),
    .depth_q                (depth_q),
    .live_nodes_q           (live_nodes_q),
    .bump_q                 (bump_q),
    .free_valid_q           (free_valid_q),
    .free_push              (list_push),
    .alloc_take             (alloc_take),
    .ram_en                 (ram_en),
    .ram_we                 (ram_we),
    .ram_addr               (ram_addr)
);
