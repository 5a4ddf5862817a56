// Assertions of the route trie on its command port, stack and node store.
module sol_trie_chk
  import sol_pkg::*;
  import sol_trie_pkg::*;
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
    input node_id_t                                   ram_addr,
    input trie_state_e                                state_q,
    input logic       [DEPTH_W-1:0]                   walk_level,
    input logic       [NODE_COUNT_W-1:0]              scan_node_q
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

  // PHASES
  // Each command passes its phases in the order of trie_phase_e and then
  // returns to idle. A step is a level descended, a level rewritten or a
  // node pair scanned, and every phase is bounded by its own steps.
  localparam int COUNT_W = $clog2(4 * NUM_NODES + 8);

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [2:0] {
    TP_IDLE,
    TP_DESCENT,
    TP_SPLIT,
    TP_ALLOC,
    TP_UP,
    TP_READ,
    TP_SCAN
  } trie_phase_e;

  function automatic trie_phase_e phase_of(trie_state_e state);
    case (state)
      T_TARGET_READ, T_TARGET_WAIT, T_TARGET_LOAD, T_READ, T_COMPARE, T_DECIDE, T_RESPOND:
      return TP_DESCENT;
      T_SPLIT_CHUNK, T_SPLIT_COUNT, T_SPLIT_KEY: return TP_SPLIT;
      T_ALLOC, T_ALLOC_WAIT, T_ALLOC_TAKE: return TP_ALLOC;
      T_UP_NEXT, T_UP_READ, T_UP_WAIT, T_UP_COMPUTE, T_UP_WRITE, T_NEW_Q, T_NEW_B, T_NEW_WRITE,
          T_ROOT:
      return TP_UP;
      T_NODE_READ, T_NODE_WAIT, T_NODE_RESPOND: return TP_READ;
      T_SCAN_READ_FIRST, T_SCAN_READ_SECOND, T_SCAN_WRITE_FIRST, T_SCAN_WRITE_SECOND, T_SCAN_SKIP:
      return TP_SCAN;
      default: return TP_IDLE;
    endcase
  endfunction

  // A descent takes three cycles for the target, two for the root read and
  // the response, and two a level. A walk up takes five a level and seven for
  // the new nodes and the root, and a scan four a node pair.
  function automatic int phase_limit(trie_phase_e phase, count_t steps);
    case (phase)
      TP_DESCENT: return 5 + 2 * int'(steps);
      TP_SPLIT: return 3;
      TP_ALLOC: return 6;
      TP_UP: return 7 + 5 * int'(steps);
      TP_READ: return 3;
      TP_SCAN: return 1 + 4 * int'(steps);
      default: return 1 << COUNT_W;
    endcase
  endfunction

  // Counters stop at their top value, so that a limit never wraps.
  function automatic count_t count_up(count_t count, logic step);
    return (count == '1) ? count : count + count_t'(step);
  endfunction

  trie_phase_e phase;
  trie_phase_e phase_q;
  logic        phase_step;
  count_t      phase_cycles;
  count_t      phase_cycles_q;
  count_t      phase_steps;
  count_t      phase_steps_q;
  logic        phase_stays;
  logic        moved_forward;
  logic        in_bound;

  assign phase = phase_of(state_q);
  assign phase_stays = phase == phase_q;
  assign phase_step = state_q inside {T_DECIDE, T_UP_READ, T_SCAN_READ_FIRST};
  assign phase_cycles = count_up(phase_stays ? phase_cycles_q : '0, 1'b1);
  assign phase_steps = count_up(phase_stays ? phase_steps_q : '0, phase_step);
  assign moved_forward = phase_stays || phase == TP_IDLE || phase > phase_q;
  assign in_bound = phase == TP_IDLE || int'(phase_cycles) <= phase_limit(phase, phase_steps);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= TP_IDLE;
      phase_cycles_q <= '0;
      phase_steps_q <= '0;
    end else begin
      phase_q <= phase;
      phase_cycles_q <= phase_cycles;
      phase_steps_q <= phase_steps;
    end
  end

  // Loop steps. The walk rewrites the levels of its own descent, and the
  // scan takes the nodes below the bump pointer in pairs. The descent depth
  // itself rests on the shape of the stored trie.
  logic descent_steps_ok;
  logic up_steps_ok;
  logic scan_steps_ok;
  logic level_ok;
  logic scan_ok;
  logic descent_ok;

  assign descent_steps_ok = phase != TP_DESCENT || phase_steps <= count_t'(TRIE_DEPTH);
  assign up_steps_ok = phase != TP_UP || phase_steps <= count_t'(depth_q);
  assign scan_steps_ok = phase != TP_SCAN || phase_steps <= count_t'(NUM_NODES / 2);

  // The levels left and the pairs scanned agree with the steps taken.
  assign level_ok = phase != TP_UP || int'(walk_level) + int'(phase_steps) == int'(depth_q)
      + int'(state_q inside {T_UP_READ, T_UP_WAIT, T_UP_COMPUTE, T_UP_WRITE});
  assign scan_ok = phase != TP_SCAN || state_q == T_SCAN_SKIP
      || (int'(scan_node_q) == 2 * (int'(phase_steps) - 1)
      && (phase_steps == count_t'(1) || int'(scan_node_q) < int'(bump_q)));

  // A descent starts at the target read, the root read or the response, and
  // each level decided leaves one cycle of slack for the compare after it.
  always_comb begin
    descent_ok = 1'b1;
    if (phase == TP_DESCENT) begin
      if (!phase_stays && !(state_q inside {T_TARGET_READ, T_READ, T_RESPOND})) descent_ok = 1'b0;
      case (state_q)
        T_TARGET_READ, T_TARGET_WAIT, T_TARGET_LOAD: begin
          descent_ok = descent_ok && phase_steps == '0 && phase_cycles <= count_t'(3);
        end
        T_READ: descent_ok = descent_ok && phase_steps == '0 && phase_cycles <= count_t'(4);
        T_DECIDE: descent_ok = descent_ok && int'(phase_cycles) <= 4 + 2 * int'(phase_steps);
        default: ;
      endcase
    end
  end

`ifdef FORMAL
  // PHASE PROOFS
  trie_descent_bound :
  assert property (@(posedge clk) !rst_n || phase != TP_DESCENT || in_bound);
  trie_descent_forward :
  assert property (@(posedge clk) !rst_n || phase_q != TP_DESCENT || moved_forward);
  trie_split_bound :
  assert property (@(posedge clk) !rst_n || phase != TP_SPLIT || in_bound);
  trie_split_forward :
  assert property (@(posedge clk) !rst_n || phase_q != TP_SPLIT || moved_forward);
  trie_alloc_bound :
  assert property (@(posedge clk) !rst_n || phase != TP_ALLOC || in_bound);
  trie_alloc_forward :
  assert property (@(posedge clk) !rst_n || phase_q != TP_ALLOC || moved_forward);
  trie_up_bound :
  assert property (@(posedge clk) !rst_n || phase != TP_UP || in_bound);
  trie_up_forward :
  assert property (@(posedge clk) !rst_n || phase_q != TP_UP || moved_forward);
  trie_read_bound :
  assert property (@(posedge clk) !rst_n || phase != TP_READ || in_bound);
  trie_read_forward :
  assert property (@(posedge clk) !rst_n || phase_q != TP_READ || moved_forward);
  trie_scan_bound :
  assert property (@(posedge clk) !rst_n || phase != TP_SCAN || in_bound);
  trie_scan_forward :
  assert property (@(posedge clk) !rst_n || phase_q != TP_SCAN || moved_forward);
  trie_descent_levels :
  assert property (@(posedge clk) !rst_n || descent_steps_ok);
  trie_descent_count :
  assert property (@(posedge clk) !rst_n || descent_ok);
  trie_up_levels :
  assert property (@(posedge clk) !rst_n || up_steps_ok);
  trie_up_level_count :
  assert property (@(posedge clk) !rst_n || level_ok);
  trie_scan_pairs :
  assert property (@(posedge clk) !rst_n || scan_steps_ok);
  trie_scan_count :
  assert property (@(posedge clk) !rst_n || scan_ok);
`else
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


  // PHASES
  a_descent_bound :
  assert property (phase == TP_DESCENT |-> in_bound);

  a_descent_forward :
  assert property (phase_q == TP_DESCENT |-> moved_forward);

  a_split_bound :
  assert property (phase == TP_SPLIT |-> in_bound);

  a_split_forward :
  assert property (phase_q == TP_SPLIT |-> moved_forward);

  a_alloc_bound :
  assert property (phase == TP_ALLOC |-> in_bound);

  a_alloc_forward :
  assert property (phase_q == TP_ALLOC |-> moved_forward);

  a_up_bound :
  assert property (phase == TP_UP |-> in_bound);

  a_up_forward :
  assert property (phase_q == TP_UP |-> moved_forward);

  a_read_bound :
  assert property (phase == TP_READ |-> in_bound);

  a_read_forward :
  assert property (phase_q == TP_READ |-> moved_forward);

  a_scan_bound :
  assert property (phase == TP_SCAN |-> in_bound);

  a_scan_forward :
  assert property (phase_q == TP_SCAN |-> moved_forward);

  a_descent_levels :
  assert property (descent_steps_ok && descent_ok);

  a_up_levels :
  assert property (up_steps_ok && level_ok);

  a_scan_pairs :
  assert property (scan_steps_ok && scan_ok);

`endif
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
    .ram_addr               (ram_addr),
    .state_q                (state_q),
    .walk_level             (walk_level),
    .scan_node_q            (scan_node_q)
);
