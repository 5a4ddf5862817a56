// Assertions of the route engine on its pools, operations and trie size.
module sol_cao_chk
  import sol_pkg::*;
  import sol_cao_pkg::*;
  import sol_trie_pkg::*;
#(
    parameter int ROUTE_COUNT_W     = ROUTE_POS_W,
    parameter int NODE_COUNT_W      = NODE_W + 1,
    parameter int LIST_COUNT_W      = 8,
    parameter int MAX_LIST          = V6_ADDR_W + 1,
    parameter int IN_FLIGHT_W       = 4,
    parameter int WRITER_TAKE_WAIT  = 30,  // cycles an operation may wait to be taken
    parameter int WRITER_ANSWER     = 12   // cycles from taking an operation to its answer
) (
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 cmd_cao_req_valid,
    input logic                                                 cao_cmd_req_ready,
    input engine_cmd_t                                          cmd_cao_req,
    input logic                                                 cao_cmd_done,
    input engine_result_t                                       cao_cmd_result,
    input logic                                                 cao_cmd_result_stamped,
    input logic                                                 cao_cmd_op_valid,
    input logic                                                 cmd_cao_op_ready,
    input slot_op_t                                             cao_cmd_op,
    input logic                                                 cmd_cao_resp_valid,
    input slot_resp_t                                           cmd_cao_resp,
    input bank_map_t                                            bankmap_cao_map,
    input logic                                                 cmd_cao_renumber_valid,
    input renumber_t                                            cmd_cao_renumber,
    input logic                                                 cao_cmd_renumber_busy,
    input route_pos_t     [             1:0]                    cao_cmd_pool_first,
    input route_pos_t     [             1:0]                    cao_cmd_pool_end,
    input logic           [             1:0]                    cao_cmd_table_used,
    input logic                                                 cao_cmd_idle,
    input route_pos_t     [             1:0]                    pool_first_q,
    input route_pos_t     [             1:0]                    pool_end_q,
    input logic           [             1:0][ROUTE_COUNT_W-1:0] routes_q,
    input logic           [             1:0][ NODE_COUNT_W-1:0] live_nodes_q,
    input chain_len_t     [             1:0]                    root_wt,
    input logic                                                 trie_cmd_valid,
    input logic                                                 trie_cmd_ready,
    input trie_cmd_t                                            trie_cmd,
    input logic                                                 trie_resp_valid,
    input logic                                                 edit_enable_q,
    input logic           [LIST_COUNT_W-1:0]                    edit_left_q,
    input logic                                                 list_load,
    input logic                                                 list_step,
    input logic                                                 list_load_ahead,
    input cao_state_e                                           state,
    input kind_e                                                kind_q,
    input logic                                                 hop_q,
    input logic                                                 issue,
    input logic           [ IN_FLIGHT_W-1:0]                    in_flight,
    input logic           [LIST_COUNT_W-1:0]                    list_count,
    input trie_state_e                                          trie_state
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int MAX_IN_FLIGHT = 8;
  localparam int BANK_COUNT_W = $clog2(NUM_BANKS + 1);
  localparam route_pos_t [1:0] BANK_ENTRIES = {
    route_pos_t'(BANK_ROWS / 2), route_pos_t'(BANK_ROWS)
  };

  logic             out_of_reset_q;
  logic             walk_open_q;
  logic             request_accept;
  logic             op_accept;
  logic             request_open_q;
  logic       [3:0] ops_open_q;
  logic       [3:0] checks_open_q;
  logic             op_held_q;
  logic             op_is_write;
  logic             op_seen_q;
  logic             check_failed_q;
  table_e           request_table_q;
  chain_len_t       longest_q;
  logic             move_seen_q;
  slot_t            last_move_src_q;
  slot_t            last_move_dst_q;
  table_e           op_table;
  logic             op_has_src;
  logic             op_has_dst;
  logic             pools_ordered;
  logic             pools_in_table;
  logic             counts_match;
  logic             nodes_bounded;
  logic             slots_in_table;
  route_pos_t [1:0] entry_count;  // from the bank map
  route_pos_t [1:0] size_q;  // from the renumber pulses
  route_pos_t [1:0] end_expected_q;
  route_pos_t [1:0] first_expected_q;
  logic             renumber_past_q;
  logic       [1:0] dropped_q;  // tables dropped by the last pulse
  logic             busy_last_q;

  assign request_accept = cmd_cao_req_valid && cao_cmd_req_ready;
  assign op_accept = cao_cmd_op_valid && cmd_cao_op_ready;
  assign op_is_write = cao_cmd_op.op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // OUTSTANDING WORK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open_q <= 1'b0;
      ops_open_q <= '0;
      checks_open_q <= '0;
      op_held_q <= 1'b0;
      op_seen_q <= 1'b0;
      check_failed_q <= 1'b0;
      move_seen_q <= 1'b0;
      request_table_q <= TBL_R4;
      longest_q <= '0;
      last_move_src_q <= '0;
      last_move_dst_q <= '0;
    end else begin
      if (request_accept) begin
        request_open_q <= 1'b1;
        request_table_q <= cmd_cao_req.table_id;
        longest_q <= root_wt[cmd_cao_req.table_id[0]];
        op_seen_q <= 1'b0;
        check_failed_q <= 1'b0;
        move_seen_q <= 1'b0;
      end else if (cao_cmd_done) begin
        request_open_q <= 1'b0;
      end
      // Answers come in issue order and every CHECK goes before any write,
      // so an answer while CHECKs are open is a CHECK's.
      ops_open_q <= ops_open_q + 4'(op_accept) - 4'(cmd_cao_resp_valid);
      checks_open_q <= checks_open_q + 4'(op_accept && cao_cmd_op.op == SOP_CHECK)
          - 4'(cmd_cao_resp_valid && checks_open_q != '0);
      op_held_q <= cao_cmd_op_valid && !cmd_cao_op_ready;
      if (cmd_cao_resp_valid && checks_open_q != '0 && cmd_cao_resp.status == SOP_SHADOW_ERR) begin
        check_failed_q <= 1'b1;
      end
      if (op_accept) begin
        op_seen_q <= 1'b1;
        if (cao_cmd_op.op == SOP_MOVE) begin
          move_seen_q <= 1'b1;
          last_move_src_q <= cao_cmd_op.src;
          last_move_dst_q <= cao_cmd_op.dst;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open_q <= 1'b0;
    end else if (trie_cmd_valid && trie_cmd_ready) begin
      walk_open_q <= trie_cmd.op == TRIE_WALK;
    end else if (trie_resp_valid) begin
      walk_open_q <= 1'b0;
    end
  end

  // TABLE SIZES
  // The map switches a cycle or more ahead of the pulse, so the engine's own
  // size follows the pulses and meets the map whenever a command is open.
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      logic [BANK_COUNT_W-1:0] banks;
      banks = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bankmap_cao_map[bank].assigned && bankmap_cao_map[bank].table_id == table_e'(index)) begin
          banks = banks + 1'b1;
        end
      end
      entry_count[index] = route_pos_t'(banks) * BANK_ENTRIES[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q <= '0;
      end_expected_q <= '0;
      first_expected_q <= '0;
      renumber_past_q <= 1'b0;
      dropped_q <= '0;
      busy_last_q <= 1'b0;
    end else begin
      renumber_past_q <= cmd_cao_renumber_valid;
      busy_last_q <= cao_cmd_renumber_busy;
      if (cmd_cao_renumber_valid) begin
        dropped_q <= cmd_cao_renumber.drop;
      end
      for (int index = 0; index < 2; index++) begin
        first_expected_q[index] <= cao_cmd_pool_first[index];
        end_expected_q[index]   <= cao_cmd_pool_end[index];
        if (cmd_cao_renumber_valid && cmd_cao_renumber.drop[index]) begin
          size_q[index] <= '0;
          first_expected_q[index] <= '0;
          end_expected_q[index] <= '0;
        end else if (cmd_cao_renumber_valid && cmd_cao_renumber.en[index]) begin
          if (cmd_cao_renumber.grow[index]) begin
            size_q[index] <= size_q[index] + BANK_ENTRIES[index];
            end_expected_q[index] <= cao_cmd_pool_end[index] + BANK_ENTRIES[index];
          end else begin
            size_q[index] <= size_q[index] - BANK_ENTRIES[index];
            end_expected_q[index] <= cao_cmd_pool_end[index] - BANK_ENTRIES[index];
          end
        end
      end
    end
  end

  // TABLE STATE
  always_comb begin
    pools_ordered  = 1'b1;
    pools_in_table = 1'b1;
    counts_match   = 1'b1;
    nodes_bounded  = 1'b1;
    for (int index = 0; index < 2; index++) begin
      if (pool_first_q[index] > pool_end_q[index]) begin
        pools_ordered = 1'b0;
      end
      if (pool_end_q[index] > size_q[index]) begin
        pools_in_table = 1'b0;
      end
      if (int'(routes_q[index]) != int'(pool_first_q[index]) + int'(size_q[index])
          - int'(pool_end_q[index])) begin
        counts_match = 1'b0;
      end
      if (int'(live_nodes_q[index]) > ((routes_q[index] == '0) ? 0
          : 2 * int'(routes_q[index]) - 1)) begin
        nodes_bounded = 1'b0;
      end
    end
  end

  // SLOT RANGE
  assign op_table = (cao_cmd_op.width_log2 == 2'd1) ? TBL_R6 : TBL_R4;
  assign op_has_src = cao_cmd_op.op inside {SOP_CHECK, SOP_MOVE};
  assign op_has_dst = cao_cmd_op.op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE,
      SOP_HIT_QUERY, SOP_CHECK};

  always_comb begin
    slots_in_table = 1'b1;
    if (op_has_dst && !(bankmap_cao_map[cao_cmd_op.dst.bank].assigned
        && bankmap_cao_map[cao_cmd_op.dst.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
    if (op_has_src && !(bankmap_cao_map[cao_cmd_op.src.bank].assigned
        && bankmap_cao_map[cao_cmd_op.src.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
    if (cao_cmd_op.retire_moved && !(bankmap_cao_map[cao_cmd_op.moved_to.bank].assigned
        && bankmap_cao_map[cao_cmd_op.moved_to.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
  end

  // PHASES
  // Every cycle of a command belongs to one engine phase, or to a trie
  // phase while the trie works on the engine's request, so the engine counts
  // only the cycles in which the trie is idle. The phases of one command
  // follow the order of phase_e, and a restore hop repeats the operation
  // phases under phase names of its own.
  localparam int WRITER_DELAY = WRITER_TAKE_WAIT + WRITER_ANSWER;
  localparam int COUNT_W = $clog2((WRITER_DELAY + 1) * (MAX_LIST + 3) + 8);

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [4:0] {
    PH_IDLE,
    PH_DESCENT,
    PH_EDGE,
    PH_RIPPLE,
    PH_CHAIN,
    PH_SIDE,
    PH_CHECK,
    PH_ISSUE,
    PH_DRAIN,
    PH_POOL,
    PH_FINISH,
    PH_WALK,
    PH_RESTORE,
    PH_HOP,
    PH_HOP_CHECK,
    PH_HOP_ISSUE,
    PH_HOP_DRAIN,
    PH_HOP_POOL,
    PH_HOP_FINISH,
    PH_HOP_WALK,
    PH_CLOSE
  } phase_e;

  // A delete finishes after its walks and its restore, so its finish is a
  // phase of its own (PH_CLOSE) at the end of the order.
  function automatic phase_e phase_of(cao_state_e ctrl_state, kind_e kind, logic hop);
    case (ctrl_state)
      C_START, C_DESCEND, C_DESCEND_WAIT, C_DECIDE: return PH_DESCENT;
      C_EDGE_CHECK, C_EDGE_WAIT: return PH_EDGE;
      C_RIPPLE, C_RIPPLE_DESCEND, C_RIPPLE_WAIT: return PH_RIPPLE;
      C_HCN_READ, C_HCN_WAIT: return PH_CHAIN;
      C_WT_READ, C_WT_WAIT, C_SIDE: return PH_SIDE;
      C_LOAD, C_CHECK: return hop ? PH_HOP_CHECK : PH_CHECK;
      C_COMMIT, C_MOVE, C_FINAL, C_SINGLE: return hop ? PH_HOP_ISSUE : PH_ISSUE;
      C_DRAIN: return hop ? PH_HOP_DRAIN : PH_DRAIN;
      C_POOL: return hop ? PH_HOP_POOL : PH_POOL;
      C_FINISH: return hop ? PH_HOP_FINISH : (kind == KIND_DELETE) ? PH_CLOSE : PH_FINISH;
      C_WALK_ROUTE, C_WALK_ROUTE_WAIT, C_WALK_MOVES, C_WALK_MOVES_WAIT:
      return hop ? PH_HOP_WALK : PH_WALK;
      C_RESTORE, C_RESTORE_WAIT, C_RESTORE_READ, C_RESTORE_READ_WAIT: return PH_RESTORE;
      C_HOP: return PH_HOP;
      default: return PH_IDLE;
    endcase
  endfunction

  // Engine cycles of a phase from its trie requests, its slot operations
  // and the operations in flight when it began. Each trie request costs the
  // cycle that issues it and the cycle that takes the answer, and each
  // operation at most WRITER_DELAY cycles of waiting for the writer.
  function automatic int phase_limit(phase_e phase, count_t requests, count_t ops, count_t entry);
    case (phase)
      PH_DESCENT, PH_SIDE: return 2 + 2 * int'(requests);
      PH_EDGE: return 2 + WRITER_DELAY;
      PH_RIPPLE, PH_RESTORE: return 1 + 2 * int'(requests);
      PH_CHAIN, PH_WALK, PH_HOP_WALK: return 2 * int'(requests);
      PH_CHECK, PH_HOP_CHECK: return 3 + WRITER_DELAY * int'(ops);
      PH_ISSUE, PH_HOP_ISSUE: return (WRITER_TAKE_WAIT + 1) * int'(ops);
      PH_DRAIN, PH_HOP_DRAIN: return 1 + WRITER_DELAY * int'(entry);
      PH_POOL, PH_FINISH, PH_HOP, PH_HOP_POOL, PH_HOP_FINISH, PH_CLOSE: return 1;
      default: return 1 << COUNT_W;
    endcase
  endfunction

  // Counters stop at their top value, so that a limit never wraps.
  function automatic count_t count_up(count_t count, logic step);
    return (count == '1) ? count : count + count_t'(step);
  endfunction

  phase_e phase;
  phase_e phase_q;
  logic   phase_stays;
  logic   trie_idle;
  logic   trie_request;
  count_t phase_cycles;
  count_t phase_cycles_q;
  count_t phase_requests;
  count_t phase_requests_q;
  count_t phase_ops;
  count_t phase_ops_q;
  count_t phase_entry;
  count_t phase_entry_q;
  logic   moved_forward;
  logic   in_bound;

  assign phase = phase_of(state, kind_q, hop_q);
  assign phase_stays = phase == phase_q;
  assign trie_idle = trie_state == T_IDLE;
  assign trie_request = trie_cmd_valid && trie_cmd_ready;
  assign phase_cycles = count_up(phase_stays ? phase_cycles_q : '0, trie_idle);
  assign phase_requests = count_up(phase_stays ? phase_requests_q : '0, trie_request);
  assign phase_ops = count_up(phase_stays ? phase_ops_q : '0, issue);
  assign phase_entry = phase_stays ? phase_entry_q : count_t'(in_flight);
  assign moved_forward = phase_stays || phase == PH_IDLE || phase > phase_q;
  assign in_bound = phase == PH_IDLE
      || int'(phase_cycles) <= phase_limit(phase, phase_requests, phase_ops, phase_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      phase_cycles_q <= '0;
      phase_requests_q <= '0;
      phase_ops_q <= '0;
      phase_entry_q <= '0;
    end else begin
      phase_q <= phase;
      phase_cycles_q <= phase_cycles;
      phase_requests_q <= phase_requests;
      phase_ops_q <= phase_ops;
      phase_entry_q <= phase_entry;
    end
  end

  // Trie handshake. The engine asks only an idle trie, waits while the trie
  // works for it, and takes each answer in a wait state. A request whose
  // answer is still due holds one engine cycle in reserve, so the cycles of
  // a reading phase equal its limit at every answer.
  logic   issuing;
  logic   waiting;
  logic   handshake_ok;
  logic   loop_ok;
  logic   pending;

  assign issuing = state inside {C_DESCEND, C_HCN_READ, C_WT_READ, C_RIPPLE_DESCEND, C_WALK_ROUTE,
      C_WALK_MOVES, C_RESTORE, C_RESTORE_READ};
  assign waiting = state inside {C_DESCEND_WAIT, C_HCN_WAIT, C_WT_WAIT, C_RIPPLE_WAIT,
      C_WALK_ROUTE_WAIT, C_WALK_MOVES_WAIT, C_RESTORE_WAIT, C_RESTORE_READ_WAIT};
  assign handshake_ok = (!issuing || trie_idle && !trie_resp_valid)
      && (!waiting || !trie_idle || trie_resp_valid) && (!trie_resp_valid || waiting)
      && (trie_idle || waiting || state == C_IDLE);
  assign pending = issuing && trie_request || waiting && !trie_idle;

  always_comb begin
    int reserve;
    reserve = int'(phase_cycles) + int'(pending);
    case (phase)
      PH_CHAIN, PH_WALK, PH_HOP_WALK: loop_ok = reserve == 2 * int'(phase_requests);
      PH_RIPPLE: loop_ok = reserve == 1 + 2 * int'(phase_requests);
      PH_SIDE: begin
        loop_ok = reserve == 2 * int'(phase_requests) + int'(state == C_WT_READ && !trie_request)
            + 2 * int'(state == C_SIDE);
      end
      PH_RESTORE: begin
        loop_ok = reserve == 2 * int'(phase_requests) + int'(state == C_RESTORE_READ && !trie_request);
      end
      default: loop_ok = 1'b1;
    endcase
    loop_ok = loop_ok || phase_cycles == '1;
  end

  // A command returns to idle only after its done pulse, so the finish lies
  // on the path of every command.
  logic done_seen_q;
  logic idle_after_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (request_accept || cao_cmd_done) begin
      done_seen_q <= !request_accept;
    end
  end

  assign idle_after_done = phase != PH_IDLE || phase_q == PH_IDLE || cao_cmd_done || done_seen_q;

  // Loop steps: chain members read and operations issued, within one chain
  // and the move cap. These rest on the shape of the stored trie.
  logic chain_steps_ok;
  logic op_steps_ok;

  assign chain_steps_ok = (!(phase inside {PH_CHAIN, PH_SIDE}) || phase_requests <= count_t'(MAX_LIST))
      && (phase != PH_RESTORE || phase_requests <= count_t'(MAX_LIST + 1));
  assign op_steps_ok = (phase != PH_CHECK || phase_ops <= count_t'(MAX_LIST))
      && (phase != PH_ISSUE || phase_ops <= count_t'(MAX_LIST + 2))
      && (phase != PH_DRAIN || phase_entry <= count_t'(MAX_LIST + 2))
      && (!(phase inside {PH_HOP_CHECK, PH_HOP_DRAIN}) || phase_ops <= count_t'(1))
      && (phase != PH_HOP_ISSUE || phase_ops <= count_t'(2))
      && (phase != PH_HOP_DRAIN || phase_entry <= count_t'(2));

`ifdef FORMAL
  // PHASE PROOFS
  route_descent_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_DESCENT || in_bound);
  route_descent_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_DESCENT || moved_forward);
  route_edge_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_EDGE || in_bound);
  route_edge_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_EDGE || moved_forward);
  route_ripple_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_RIPPLE || in_bound);
  route_ripple_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_RIPPLE || moved_forward);
  route_chain_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_CHAIN || in_bound);
  route_chain_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_CHAIN || moved_forward);
  route_side_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_SIDE || in_bound);
  route_side_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_SIDE || moved_forward);
  route_check_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_CHECK || in_bound);
  route_check_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_CHECK || moved_forward);
  route_issue_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_ISSUE || in_bound);
  route_issue_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_ISSUE || moved_forward);
  route_drain_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_DRAIN || in_bound);
  route_drain_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_DRAIN || moved_forward);
  route_pool_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_POOL || in_bound);
  route_pool_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_POOL || moved_forward);
  route_finish_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_FINISH || in_bound);
  route_finish_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_FINISH || moved_forward);
  route_walk_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_WALK || in_bound);
  route_walk_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_WALK || moved_forward);
  route_restore_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_RESTORE || in_bound);
  route_restore_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_RESTORE || moved_forward);
  route_hop_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP || in_bound);
  route_hop_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP || moved_forward);
  route_hop_check_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP_CHECK || in_bound);
  route_hop_check_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP_CHECK || moved_forward);
  route_hop_issue_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP_ISSUE || in_bound);
  route_hop_issue_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP_ISSUE || moved_forward);
  route_hop_drain_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP_DRAIN || in_bound);
  route_hop_drain_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP_DRAIN || moved_forward);
  route_hop_pool_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP_POOL || in_bound);
  route_hop_pool_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP_POOL || moved_forward);
  route_hop_finish_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP_FINISH || in_bound);
  route_hop_finish_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP_FINISH || moved_forward);
  route_hop_walk_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_HOP_WALK || in_bound);
  route_hop_walk_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_HOP_WALK || moved_forward);
  route_close_bound :
  assert property (@(posedge clk) !rst_n || phase != PH_CLOSE || in_bound);
  route_close_forward :
  assert property (@(posedge clk) !rst_n || phase_q != PH_CLOSE || moved_forward);
  route_idle_after_done :
  assert property (@(posedge clk) !rst_n || idle_after_done);
  route_trie_handshake :
  assert property (@(posedge clk) !rst_n || handshake_ok);
  route_loop_count :
  assert property (@(posedge clk) !rst_n || loop_ok);
  route_chain_steps :
  assert property (@(posedge clk) !rst_n || chain_steps_ok);
  route_op_steps :
  assert property (@(posedge clk) !rst_n || op_steps_ok);
`else
  // Set at the first clock edge; a checker variable, so a start value is fine
  bit ticked_q;
  initial ticked_q = 1'b0;
  always @(posedge clk) ticked_q <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!out_of_reset_q || !ticked_q);

  // POOLS AND COUNTS
  a_pools_ordered :
  assert property (pools_ordered);

  a_pools_in_table :
  assert property (pools_in_table);

  a_route_count :
  assert property (counts_match);

  a_size_map :
  assert property (request_open_q |-> size_q[request_table_q[0]] == entry_count[request_table_q[0]]);

  // RENUMBER
  a_renumber_idle :
  assert property (cmd_cao_renumber_valid |-> cao_cmd_idle && !request_open_q && !cmd_cao_req_valid);

  a_renumber_busy :
  assert property (cmd_cao_renumber_valid |=> cao_cmd_renumber_busy);

  a_no_request_in_renumber :
  assert property (cao_cmd_renumber_busy |-> !cao_cmd_req_ready && !cao_cmd_idle && !request_accept);

  // A bank leaves only when it lies wholly in the pool.
  a_shrink_in_pool :
  assert property (cmd_cao_renumber_valid |-> (!cmd_cao_renumber.en[0] || cmd_cao_renumber.grow[0]
      || int'(cao_cmd_pool_end[0]) - int'(cao_cmd_pool_first[0]) >= int'(BANK_ENTRIES[0]))
      && (!cmd_cao_renumber.en[1] || cmd_cao_renumber.grow[1]
      || int'(cao_cmd_pool_end[1]) - int'(cao_cmd_pool_first[1]) >= int'(BANK_ENTRIES[1])));

  a_renumber_bounds :
  assert property (renumber_past_q |-> cao_cmd_pool_first == first_expected_q
      && cao_cmd_pool_end == end_expected_q);

  // DROP
  // A dropped table owns no bank in the engine's view and holds no route.
  a_drop_alone :
  assert property (cmd_cao_renumber_valid |-> (cmd_cao_renumber.drop & cmd_cao_renumber.en) == '0);

  a_drop_empty :
  assert property (renumber_past_q |-> (!dropped_q[0] || routes_q[0] == '0
      && !cao_cmd_table_used[0]) && (!dropped_q[1] || routes_q[1] == '0 && !cao_cmd_table_used[1]));

  a_drop_nodes_freed :
  assert property (busy_last_q && !cao_cmd_renumber_busy
      |-> (!dropped_q[0] || live_nodes_q[0] == '0) && (!dropped_q[1] || live_nodes_q[1] == '0));

  a_used :
  assert property (cao_cmd_table_used[0] == (routes_q[0] != '0)
      && cao_cmd_table_used[1] == (routes_q[1] != '0));

  // Between commands the trie holds at most 2n - 1 nodes for n routes.
  a_node_bound :
  assert property (cao_cmd_idle |-> nodes_bounded);

  // REQUESTS
  a_handshake_known :
  assert property (!$isunknown(
      {
        cmd_cao_req_valid,
        cao_cmd_req_ready,
        cao_cmd_done,
        cao_cmd_op_valid,
        cmd_cao_op_ready,
        cmd_cao_resp_valid,
        cao_cmd_idle
      }
  ));

  // Ready rises with done at the earliest, and only once the trie is idle.
  a_ready_idle :
  assert property (cao_cmd_req_ready |-> (!request_open_q || cao_cmd_done) && cao_cmd_idle);

  a_done_requested :
  assert property (cao_cmd_done |-> request_open_q);

  a_done_pulse :
  assert property (cao_cmd_done |=> !cao_cmd_done);

  a_result_stamped :
  assert property (cao_cmd_done |-> cao_cmd_result_stamped == op_seen_q);

  a_result_known :
  assert property (cao_cmd_done |-> !$isunknown({cao_cmd_result, cao_cmd_result_stamped}));

  // Every chain the command shifts lies in the trie before it, and the hop
  // is made only within the cap, so the trie's longest chain at the start
  // bounds the moves.
  a_move_cap :
  assert property (cao_cmd_done |-> cao_cmd_result.moves <= MOVE_CNT_W'(longest_q));

  // SLOT OPERATIONS
  a_op_in_request :
  assert property (cao_cmd_op_valid |-> request_open_q);

  a_no_op_when_idle :
  assert property (cao_cmd_idle |-> !cao_cmd_op_valid && !trie_cmd_valid && ops_open_q == '0);

  a_ops_bound :
  assert property (ops_open_q <= 4'(MAX_IN_FLIGHT));

  a_op_stable :
  assert property (cao_cmd_op_valid && !cmd_cao_op_ready |=> cao_cmd_op_valid && $stable(
      cao_cmd_op
  ));

  a_resp_expected :
  assert property (cmd_cao_resp_valid |-> ops_open_q != '0);

  // A CHECK already on the port when another one fails may still go. After
  // the commit only the hop's CHECK may fail, and the command then stops.
  a_op_after_failure :
  assert property (cao_cmd_op_valid && !op_held_q |-> !check_failed_q);

  a_write_after_checks :
  assert property (op_accept && op_is_write |-> checks_open_q == '0 && !check_failed_q);

  a_done_answered :
  assert property (cao_cmd_done |-> ops_open_q == '0 && !cao_cmd_op_valid);

  a_op_known :
  assert property (cao_cmd_op_valid |-> !$isunknown(cao_cmd_op));

  a_op_width :
  assert property (cao_cmd_op_valid |-> cao_cmd_op.width_log2 == table_width_log2(
      request_table_q
  ) && request_table_q inside {TBL_R4, TBL_R6});

  a_op_in_table :
  assert property (cao_cmd_op_valid |-> slots_in_table);

  a_write_valid :
  assert property (cao_cmd_op_valid && cao_cmd_op.op inside {SOP_WRITE, SOP_AD_WRITE} |->
      cao_cmd_op.valid == ((request_table_q == TBL_R6) ? 4'b0011 : 4'b0001));

  // The rewrite of a present key is the command's only operation.
  a_rewrite_alone :
  assert property (cao_cmd_op_valid && cao_cmd_op.op == SOP_AD_WRITE |->
      !op_seen_q && !cao_cmd_op.retire_moved);

  a_retire_chain :
  assert property (cao_cmd_op_valid && cao_cmd_op.retire_moved |->
      move_seen_q && cao_cmd_op.dst == last_move_src_q && cao_cmd_op.moved_to == last_move_dst_q);

  // TRIE
  // Every moved node lies on the walk's path, so the walk takes every edit.
  a_edits_taken :
  assert property (walk_open_q && trie_resp_valid && edit_enable_q |-> edit_left_q == '0);

  // MOVE LIST
  // The list picks its next entry by the early load flag and is enabled by
  // the late one, so the two must agree whenever it moves.
  a_list_load_ahead :
  assert property (list_load || list_step |-> list_load_ahead == list_load);


  // PHASES
  a_descent_bound :
  assert property (phase == PH_DESCENT |-> in_bound);

  a_descent_forward :
  assert property (phase_q == PH_DESCENT |-> moved_forward);

  a_edge_bound :
  assert property (phase == PH_EDGE |-> in_bound);

  a_edge_forward :
  assert property (phase_q == PH_EDGE |-> moved_forward);

  a_ripple_bound :
  assert property (phase == PH_RIPPLE |-> in_bound);

  a_ripple_forward :
  assert property (phase_q == PH_RIPPLE |-> moved_forward);

  a_chain_bound :
  assert property (phase == PH_CHAIN |-> in_bound);

  a_chain_forward :
  assert property (phase_q == PH_CHAIN |-> moved_forward);

  a_side_bound :
  assert property (phase == PH_SIDE |-> in_bound);

  a_side_forward :
  assert property (phase_q == PH_SIDE |-> moved_forward);

  a_check_bound :
  assert property (phase == PH_CHECK |-> in_bound);

  a_check_forward :
  assert property (phase_q == PH_CHECK |-> moved_forward);

  a_issue_bound :
  assert property (phase == PH_ISSUE |-> in_bound);

  a_issue_forward :
  assert property (phase_q == PH_ISSUE |-> moved_forward);

  a_drain_bound :
  assert property (phase == PH_DRAIN |-> in_bound);

  a_drain_forward :
  assert property (phase_q == PH_DRAIN |-> moved_forward);

  a_pool_bound :
  assert property (phase == PH_POOL |-> in_bound);

  a_pool_forward :
  assert property (phase_q == PH_POOL |-> moved_forward);

  a_finish_bound :
  assert property (phase == PH_FINISH |-> in_bound);

  a_finish_forward :
  assert property (phase_q == PH_FINISH |-> moved_forward);

  a_walk_bound :
  assert property (phase == PH_WALK |-> in_bound);

  a_walk_forward :
  assert property (phase_q == PH_WALK |-> moved_forward);

  a_restore_bound :
  assert property (phase == PH_RESTORE |-> in_bound);

  a_restore_forward :
  assert property (phase_q == PH_RESTORE |-> moved_forward);

  a_hop_bound :
  assert property (phase == PH_HOP |-> in_bound);

  a_hop_forward :
  assert property (phase_q == PH_HOP |-> moved_forward);

  a_hop_check_bound :
  assert property (phase == PH_HOP_CHECK |-> in_bound);

  a_hop_check_forward :
  assert property (phase_q == PH_HOP_CHECK |-> moved_forward);

  a_hop_issue_bound :
  assert property (phase == PH_HOP_ISSUE |-> in_bound);

  a_hop_issue_forward :
  assert property (phase_q == PH_HOP_ISSUE |-> moved_forward);

  a_hop_drain_bound :
  assert property (phase == PH_HOP_DRAIN |-> in_bound);

  a_hop_drain_forward :
  assert property (phase_q == PH_HOP_DRAIN |-> moved_forward);

  a_hop_pool_bound :
  assert property (phase == PH_HOP_POOL |-> in_bound);

  a_hop_pool_forward :
  assert property (phase_q == PH_HOP_POOL |-> moved_forward);

  a_hop_finish_bound :
  assert property (phase == PH_HOP_FINISH |-> in_bound);

  a_hop_finish_forward :
  assert property (phase_q == PH_HOP_FINISH |-> moved_forward);

  a_hop_walk_bound :
  assert property (phase == PH_HOP_WALK |-> in_bound);

  a_hop_walk_forward :
  assert property (phase_q == PH_HOP_WALK |-> moved_forward);

  a_close_bound :
  assert property (phase == PH_CLOSE |-> in_bound);

  a_close_forward :
  assert property (phase_q == PH_CLOSE |-> moved_forward);

  a_idle_after_done :
  assert property (idle_after_done);

  a_trie_handshake :
  assert property (handshake_ok);

  a_loop_count :
  assert property (loop_ok);

  a_chain_steps :
  assert property (chain_steps_ok);

  a_op_steps :
  assert property (op_steps_ok);

`endif
endmodule

// The proofs run the engine against a writer model of their own pace.
`ifndef SOL_CAO_WRITER_TAKE_WAIT
`define SOL_CAO_WRITER_TAKE_WAIT 30
`endif
`ifndef SOL_CAO_WRITER_ANSWER
`define SOL_CAO_WRITER_ANSWER 12
`endif

bind sol_cao sol_cao_chk #(
    .ROUTE_COUNT_W   (sol_pkg::ROUTE_POS_W),
    .NODE_COUNT_W    (sol_pkg::NODE_W + 1),
    .LIST_COUNT_W    (LIST_COUNT_W),
    .MAX_LIST        (MAX_LIST),
    .WRITER_TAKE_WAIT(`SOL_CAO_WRITER_TAKE_WAIT),
    .WRITER_ANSWER   (`SOL_CAO_WRITER_ANSWER)
) u_cao_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_cao_req_valid     (cmd_cao_req_valid),
    .cao_cmd_req_ready     (cao_cmd_req_ready),
    .cmd_cao_req           (cmd_cao_req),
    .cao_cmd_done          (cao_cmd_done),
    .cao_cmd_result        (cao_cmd_result),
    .cao_cmd_result_stamped(cao_cmd_result_stamped),
    .cao_cmd_op_valid      (cao_cmd_op_valid),
    .cmd_cao_op_ready      (cmd_cao_op_ready),
    .cao_cmd_op            (cao_cmd_op),
    .cmd_cao_resp_valid    (cmd_cao_resp_valid),
    .cmd_cao_resp          (cmd_cao_resp),
    .bankmap_cao_map       (bankmap_cao_map),
    .cmd_cao_renumber_valid(cmd_cao_renumber_valid),
    .cmd_cao_renumber      (cmd_cao_renumber),
    .cao_cmd_renumber_busy (cao_cmd_renumber_busy),
    .cao_cmd_pool_first    (cao_cmd_pool_first),
    .cao_cmd_pool_end      (cao_cmd_pool_end),
    .cao_cmd_table_used    (cao_cmd_table_used),
    .cao_cmd_idle          (cao_cmd_idle),
    .pool_first_q          (u_pool.pool_first_q),
    .pool_end_q            (u_pool.pool_end_q),
    .routes_q              (u_pool.routes_q),
    .live_nodes_q          (u_seq.u_trie.live_nodes_q),
    .root_wt               (root_wt),
    .trie_cmd_valid        (trie_cmd_valid),
    .trie_cmd_ready        (trie_cmd_ready),
    .trie_cmd              (trie_cmd),
    .trie_resp_valid       (trie_resp_valid),
    .edit_enable_q         (u_list.edit_enable_q),
    .edit_left_q           (u_list.edit_left_q),
    .list_load             (list_load),
    .list_step             (list_step),
    .list_load_ahead       (list_load_ahead),
    .state                 (state),
    .kind_q                (kind_q),
    .hop_q                 (hop_q),
    .issue                 (issue),
    .in_flight             (u_ops.in_flight),
    .list_count            (list_count),
    .trie_state            (u_seq.u_trie.state_q)
);
