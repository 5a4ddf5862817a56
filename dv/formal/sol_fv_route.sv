// Proof harness of the route engine against a slot writer model and a record of the live routes.
module sol_fv_route
  import sol_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cmd_valid,
    input logic [          1:0] cmd_kind,       // 0 insert, 1 delete, 2 HIT_QUERY, 3 insert
    input logic [    VRF_W-1:0] cmd_vrf,
    input logic [          2:0] cmd_len,        // taken as V4_ADDR_W when larger
    input logic [V4_ADDR_W-1:0] cmd_addr,       // bits past the length are free
    input logic                 cmd_hit_clear,
    input logic                 op_ready,
    input logic                 answer,
    input logic                 check_fail,     // SOL_FV_ROUTE_CHECK_FAIL only
    input logic                 query_hit
);
  localparam int ADDR_W = V4_ADDR_W;
  localparam int LEN_W = $clog2(ADDR_W + 1);
  // The proof keeps to VRF 0, and the simulation uses both VRFs.
`ifdef FORMAL
  localparam int NUM_VRF = 1;
`else
  localparam int NUM_VRF = 1 << VRF_W;
`endif
  localparam int TREE_SIZE = (2 << ADDR_W) - 1;  // prefixes of one VRF
  localparam int NUM_KEYS = NUM_VRF * TREE_SIZE;
  localparam int SLOTS = BANK_ROWS;  // R4 positions of the one bank
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int DEPTH = 8;  // writer answers in flight
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int STAMP_W = 8;
  localparam int CYCLE_W = 10;

  // Writer pace: the model takes an operation after at most READY_WAIT
  // cycles of waiting, and gives each answer at most ANSWER_WAIT + 1 cycles
  // after the later of its operation's take and the answer before it. The
  // phase proofs of the writer waits also run at the writer's own figures.
`ifdef SOL_FV_ROUTE_WRITER_FIGURES
  localparam int READY_WAIT = 30;
  localparam int ANSWER_WAIT = 11;
`else
  localparam int READY_WAIT = 1;
  localparam int ANSWER_WAIT = 2;
`endif
  localparam int WRITER_DELAY = READY_WAIT + ANSWER_WAIT + 1;

  // Completion bound from the commit latency formulas of the route engine
  // (architecture, Route engine) at this size: d = TRIE_DEPTH levels, at
  // most h + w = 2 * CHAIN members read and k = CHAIN moves, R the model's
  // answer delay, and both delete forms summed into one. A delete completes
  // after two walks, each a descent of 3 and a rewrite of 5 cycles per
  // level, the restore chain reads and one hop with its own walk.
  localparam int CHAIN = ADDR_W + 1;
  localparam int INSERT_COMMIT = 3 * TRIE_DEPTH + 5 * (2 * CHAIN) + 2 * CHAIN + WRITER_DELAY + 10;
  localparam int DELETE_COMMIT = 3 * TRIE_DEPTH + 3 * TRIE_DEPTH + 6 * CHAIN + 2 * WRITER_DELAY + 20;
  localparam int WALK = 8 * TRIE_DEPTH;
  localparam int RESTORE = 3 * TRIE_DEPTH + 5 * CHAIN;
  localparam int HOP = 3 * WRITER_DELAY + WALK + 10;
  localparam int DONE_BOUND = (INSERT_COMMIT > DELETE_COMMIT + 2 * WALK + RESTORE + HOP) ?
      INSERT_COMMIT : DELETE_COMMIT + 2 * WALK + RESTORE + HOP;

  typedef enum logic [1:0] {
    KIND_INSERT,
    KIND_DELETE,
    KIND_QUERY
  } kind_e;

  typedef struct packed {
    logic [VRF_W-1:0]  vrf;
    logic [LEN_W-1:0]  len;
    logic [ADDR_W-1:0] addr;  // zero past len
  } route_t;

  typedef struct packed {
    logic     valid;
    route_t   route;
    node_id_t owner;
  } slot_entry_t;

  typedef logic [NUM_KEYS-1:0] record_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  function automatic logic [ADDR_W-1:0] addr_mask(logic [LEN_W-1:0] len);
    return ~({ADDR_W{1'b1}} >> len);
  endfunction

  // a covers b, or is b
  function automatic logic covers(route_t a, route_t b);
    return a.vrf == b.vrf && a.len <= b.len && (b.addr & addr_mask(a.len)) == a.addr;
  endfunction

  function automatic int key_index(route_t route);
    return int'(route.vrf) * TREE_SIZE + (1 << route.len) - 1
        + int'(route.addr >> (ADDR_W - int'(route.len)));
  endfunction

  // Longest chain of live prefixes, over every root path of every VRF
  function automatic logic [LEN_W:0] longest_chain(record_t record);
    logic [LEN_W:0] longest;
    longest = '0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int leaf = 0; leaf < (1 << ADDR_W); leaf++) begin
        logic [LEN_W:0] count;
        count = '0;
        for (int len = 0; len <= ADDR_W; len++) begin
          count = count + (LEN_W + 1)'(record[vrf*TREE_SIZE+(1<<len)-1+(leaf>>(ADDR_W-len))]);
        end
        if (count > longest) longest = count;
      end
    end
    return longest;
  endfunction

  function automatic logic [SLOT_COUNT_W-1:0] live_count(record_t record);
    logic [SLOT_COUNT_W-1:0] count;
    count = '0;
    for (int key = 0; key < NUM_KEYS; key++) begin
      count = count + SLOT_COUNT_W'(record[key]);
    end
    return count;
  endfunction

  // DESIGN
  logic cmd_cao_req_valid;
  logic cao_cmd_req_ready;
  engine_cmd_t cmd_cao_req;
  logic cao_cmd_done;
  engine_result_t cao_cmd_result;
  logic cao_cmd_result_stamped;
  logic cao_cmd_op_valid;
  logic cmd_cao_op_ready;
  slot_op_t cao_cmd_op;
  logic cmd_cao_resp_valid;
  slot_resp_t cmd_cao_resp;
  bank_map_t bankmap_cao_map;
  logic cmd_cao_renumber_valid;
  renumber_t cmd_cao_renumber;
  logic cao_cmd_renumber_busy;
  route_pos_t [1:0] cao_cmd_pool_first;
  route_pos_t [1:0] cao_cmd_pool_end;
  logic [1:0] cao_cmd_table_used;
  logic cao_cmd_idle;

  sol_cao u_cao (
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
      .cao_cmd_idle          (cao_cmd_idle)
  );

  // COMMAND STREAM
  // The one bank is R4 from reset, and the renumber that follows the map
  // change opens the pool before the first command.
  logic started_q;
  kind_e request_kind;
  route_t request_route;
  logic [LEN_W-1:0] request_len;
  logic [VRF_W-1:0] request_vrf;
  logic request_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign bankmap_cao_map[0] = '{assigned: 1'b1, table_id: TBL_R4, rank: '0};
  assign cmd_cao_renumber_valid = !started_q;
  assign cmd_cao_renumber = '{drop: 2'b00, en: 2'b01, grow: 2'b01};

  assign request_len = (cmd_len > LEN_W'(ADDR_W)) ? LEN_W'(ADDR_W) : cmd_len;
  assign request_kind = (cmd_kind == 2'd1) ? KIND_DELETE :
      (cmd_kind == 2'd2) ? KIND_QUERY : KIND_INSERT;
  assign request_vrf = (NUM_VRF == 1) ? '0 : cmd_vrf;
  assign request_route = '{
          vrf: request_vrf,
          len: request_len,
          addr: cmd_addr & addr_mask(request_len)
      };

  always_comb begin
    cmd_cao_req = '0;
    cmd_cao_req.opcode = (request_kind == KIND_INSERT) ? OP_ROUTE_INSERT :
        (request_kind == KIND_DELETE) ? OP_ROUTE_DELETE : OP_HIT_QUERY;
    cmd_cao_req.table_id = TBL_R4;
    cmd_cao_req.prefix_len = PREFIX_LEN_W'(request_len);
    cmd_cao_req.route_key = {request_vrf, cmd_addr};
    cmd_cao_req.hit_clear = cmd_hit_clear && request_kind == KIND_QUERY;
  end

  assign cmd_cao_req_valid = cmd_valid && started_q;
  assign request_accept = cmd_cao_req_valid && cao_cmd_req_ready;

  // WRITER MODEL
  // Operations take effect on the abstract array when they are taken, and
  // the answers follow in order. A CHECK answers with the owner of its
  // source.
  typedef struct packed {
    logic   error;
    slot_t  err_slot;
    owner_t owner;
    stamp_t stamp;
    logic   hit;
  } answer_t;

  slot_entry_t [SLOTS-1:0] array_q;
  answer_t [DEPTH-1:0] answers_q;
  logic [INDEX_W-1:0] answer_head_q;
  logic [INDEX_W-1:0] answer_tail_q;
  logic [INDEX_W:0] answer_count_q;
  cycle_t ready_wait_q;
  cycle_t answer_age_q;
  stamp_t stamp_q;
  logic op_accept;
  logic answer_fire;
  row_idx_t op_dst;
  row_idx_t op_src;
  answer_t new_answer;
  logic check_error;
  logic writer_ready_free;
  logic writer_answer_free;

`ifdef SOL_FV_ROUTE_FAST_WRITER
  assign writer_ready_free  = 1'b1;
  assign writer_answer_free = 1'b1;
`else
  assign writer_ready_free  = op_ready;
  assign writer_answer_free = answer;
`endif

  assign cmd_cao_op_ready = writer_ready_free || ready_wait_q >= cycle_t'(READY_WAIT);
  assign op_accept = cao_cmd_op_valid && cmd_cao_op_ready;
  assign op_dst = cao_cmd_op.dst.row;
  assign op_src = cao_cmd_op.src.row;

`ifdef SOL_FV_ROUTE_CHECK_FAIL
  assign check_error = check_fail && cao_cmd_op.op == SOP_CHECK;
`else
  assign check_error = 1'b0;
`endif

  always_comb begin
    new_answer = '0;
    new_answer.stamp = stamp_q;
    new_answer.error = check_error;
    if (check_error) new_answer.err_slot = cao_cmd_op.src;
    if (cao_cmd_op.op == SOP_CHECK) new_answer.owner = array_q[op_src].owner;
    if (cao_cmd_op.op == SOP_HIT_QUERY) new_answer.hit = query_hit;
  end

  assign answer_fire = answer_count_q != '0 && (writer_answer_free || answer_age_q >= cycle_t'(ANSWER_WAIT));
  assign cmd_cao_resp_valid = answer_fire;

  always_comb begin
    cmd_cao_resp = '0;
    cmd_cao_resp.status = answers_q[answer_head_q].error ? SOP_SHADOW_ERR : SOP_OK;
    cmd_cao_resp.stamp = seq_t'(answers_q[answer_head_q].stamp);
    cmd_cao_resp.hit = answers_q[answer_head_q].hit;
    cmd_cao_resp.err_slot = answers_q[answer_head_q].err_slot;
    cmd_cao_resp.owner = answers_q[answer_head_q].owner;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_head_q <= '0;
      answer_tail_q <= '0;
      answer_count_q <= '0;
      ready_wait_q <= '0;
      answer_age_q <= '0;
      stamp_q <= '0;
    end else begin
      if (op_accept) begin
        answer_tail_q <= answer_tail_q + 1'b1;
        stamp_q <= stamp_q + 1'b1;
      end
      if (answer_fire) begin
        answer_head_q <= answer_head_q + 1'b1;
      end
      answer_count_q <= answer_count_q + (INDEX_W + 1)'(op_accept) - (INDEX_W + 1)'(answer_fire);
      ready_wait_q   <= (cao_cmd_op_valid && !cmd_cao_op_ready) ? ready_wait_q + 1'b1 : '0;
      if (answer_fire || answer_count_q == '0) begin
        answer_age_q <= '0;
      end else begin
        answer_age_q <= answer_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_accept) begin
      answers_q[answer_tail_q] <= new_answer;
    end
  end

  // ABSTRACT ARRAY
  // A WRITE or AD_WRITE stores the command's route with the owner it names.
  // The source of the last MOVE is the only entry that may be valid twice.
  route_t command_route_q;
  kind_e  command_kind_q;
  route_t moving_route_q;
  logic   moving_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_q <= '0;
      moving_valid_q <= 1'b0;
      moving_route_q <= '0;
    end else if (op_accept) begin
      case (cao_cmd_op.op)
        SOP_WRITE, SOP_AD_WRITE: begin
          array_q[op_dst] <= '{
              valid: 1'b1,
              route: command_route_q,
              owner: owner_t'(cao_cmd_op.owner)
          };
        end
        SOP_MOVE: begin
          array_q[op_dst] <= array_q[op_src];
          moving_valid_q  <= array_q[op_src].valid;
          moving_route_q  <= array_q[op_src].route;
        end
        SOP_INVALIDATE: array_q[op_dst] <= '0;
        default: ;
      endcase
    end
  end

  // RECORD
  // The routes that the command stream has inserted and not deleted, as of
  // the completions. The command in flight changes its own route at its
  // commit operation. A completion can come in the cycle that the next
  // command is taken, so that command sees the record with it.
  record_t record_q;
  record_t record_next;
  record_t expected_live;
  logic busy_q;
  logic committed_q;
  logic commit_op;
  logic bank_op;
  logic [2:0] commit_count_q;
  stamp_t commit_stamp_q;
  logic any_op_q;
  logic bank_ops_q;
  logic check_error_q;
  logic [MOVE_CNT_W-1:0] moves_q;
  logic [LEN_W:0] chain_before_q;
  logic command_present_q;
  logic command_full_q;
  cycle_t age_q;
  logic ancestor_moved_q;  // Case I
  logic descendant_moved_q;  // Case II
  logic ripple_moved_q;
  logic hop_checked_q;
  logic hop_moved_q;
  route_t move_route;

  always_comb begin
    commit_op = 1'b0;
    case (cao_cmd_op.op)
      SOP_WRITE, SOP_AD_WRITE, SOP_HIT_QUERY: commit_op = 1'b1;
      SOP_INVALIDATE: begin
        commit_op = command_kind_q == KIND_DELETE && array_q[op_dst].valid
            && array_q[op_dst].route == command_route_q;
      end
      default: ;
    endcase
  end

  assign bank_op = cao_cmd_op.op != SOP_CHECK;
  assign move_route = array_q[op_src].route;

  always_comb begin
    record_next = record_q;
    if (cao_cmd_done && cao_cmd_result.status == ST_OK) begin
      if (command_kind_q == KIND_INSERT) record_next[key_index(command_route_q)] = 1'b1;
      if (command_kind_q == KIND_DELETE) record_next[key_index(command_route_q)] = 1'b0;
    end
  end

  always_comb begin
    expected_live = record_q;
    if (committed_q && command_kind_q == KIND_INSERT) begin
      expected_live[key_index(command_route_q)] = 1'b1;
    end
    if (committed_q && command_kind_q == KIND_DELETE) begin
      expected_live[key_index(command_route_q)] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
      busy_q <= 1'b0;
      committed_q <= 1'b0;
      commit_count_q <= '0;
      commit_stamp_q <= '0;
      any_op_q <= 1'b0;
      bank_ops_q <= 1'b0;
      check_error_q <= 1'b0;
      moves_q <= '0;
      chain_before_q <= '0;
      command_kind_q <= KIND_QUERY;
      command_route_q <= '0;
      command_present_q <= 1'b0;
      command_full_q <= 1'b0;
      age_q <= '0;
      ancestor_moved_q <= 1'b0;
      descendant_moved_q <= 1'b0;
      ripple_moved_q <= 1'b0;
      hop_checked_q <= 1'b0;
      hop_moved_q <= 1'b0;
    end else begin
      record_q <= record_next;
      if (request_accept) begin
        busy_q <= 1'b1;
        committed_q <= 1'b0;
        commit_count_q <= '0;
        any_op_q <= 1'b0;
        bank_ops_q <= 1'b0;
        check_error_q <= 1'b0;
        moves_q <= '0;
        chain_before_q <= longest_chain(record_next);
        command_kind_q <= request_kind;
        command_route_q <= request_route;
        command_present_q <= record_next[key_index(request_route)];
        command_full_q <= live_count(record_next) == SLOT_COUNT_W'(SLOTS);
        age_q <= '0;
        ancestor_moved_q <= 1'b0;
        descendant_moved_q <= 1'b0;
        ripple_moved_q <= 1'b0;
        hop_checked_q <= 1'b0;
        hop_moved_q <= 1'b0;
      end else begin
        if (cao_cmd_done) busy_q <= 1'b0;
        if (cao_cmd_done) committed_q <= 1'b0;
        if (busy_q && !cao_cmd_done) age_q <= age_q + 1'b1;
        if (op_accept) begin
          any_op_q <= 1'b1;
          if (bank_op) bank_ops_q <= 1'b1;
          if (cao_cmd_op.op == SOP_MOVE) moves_q <= moves_q + 1'b1;

          // Kinds of move
          if (cao_cmd_op.op == SOP_MOVE && command_kind_q == KIND_INSERT) begin
            if (covers(move_route, command_route_q)) ancestor_moved_q <= 1'b1;
            if (covers(command_route_q, move_route)) descendant_moved_q <= 1'b1;
          end

          // A delete's CHECK after its commit starts the restore hop.
          if (command_kind_q == KIND_DELETE && commit_count_q != '0) begin
            if (cao_cmd_op.op == SOP_CHECK) hop_checked_q <= 1'b1;
            if (cao_cmd_op.op == SOP_MOVE && !hop_checked_q) ripple_moved_q <= 1'b1;
            if (cao_cmd_op.op == SOP_MOVE && hop_checked_q) hop_moved_q <= 1'b1;
          end
          if (commit_op) begin
            commit_count_q <= commit_count_q + 1'b1;
            commit_stamp_q <= stamp_q;
            if (command_kind_q != KIND_QUERY) committed_q <= 1'b1;
          end
        end
        if (answer_fire && answers_q[answer_head_q].error && commit_count_q == '0) begin
          check_error_q <= 1'b1;
        end
      end
    end
  end

  // CHECKS
  // Array order: no valid slot covers a route held in a later slot.
  logic order_ok;
  logic no_loss_ok;
  logic no_ghost_ok;
  logic one_copy_ok;
  logic op_form_ok;
  logic commit_ok;
  logic status_ok;
  logic move_cap_ok;
  logic move_count_ok;
  logic done_bound_ok;
  logic pool_ok;
  logic distance_ok;
  logic quiet;
  logic [2:0] copy_pairs;

  always_comb begin
    order_ok = 1'b1;
    for (int high = 0; high < SLOTS; high++) begin
      for (int low = high + 1; low < SLOTS; low++) begin
        if (array_q[high].valid && array_q[low].valid && covers(
                array_q[high].route, array_q[low].route
            ) && array_q[high].route != array_q[low].route) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    no_ghost_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (array_q[slot].valid && !expected_live[key_index(array_q[slot].route)]) begin
        no_ghost_ok = 1'b0;
      end
    end
  end

  always_comb begin
    no_loss_ok = 1'b1;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int len = 0; len <= ADDR_W; len++) begin
        for (int top = 0; top < (1 << len); top++) begin
          route_t route;
          logic   found;
          route = '{vrf: VRF_W'(vrf), len: LEN_W'(len), addr: ADDR_W'(top << (ADDR_W - len))};
          found = 1'b0;
          for (int slot = 0; slot < SLOTS; slot++) begin
            found = found || (array_q[slot].valid && array_q[slot].route == route);
          end
          if (expected_live[vrf*TREE_SIZE+(1<<len)-1+top] && !found) no_loss_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    copy_pairs  = '0;
    one_copy_ok = 1'b1;
    for (int first = 0; first < SLOTS; first++) begin
      for (int second = first + 1; second < SLOTS; second++) begin
        if (array_q[first].valid && array_q[second].valid
            && array_q[first].route == array_q[second].route) begin
          copy_pairs = copy_pairs + 1'b1;
          if (!moving_valid_q || array_q[first].route != moving_route_q) one_copy_ok = 1'b0;
        end
      end
    end
    if (copy_pairs > 3'd1) one_copy_ok = 1'b0;
  end

  // Operations name R4 entries of the one bank, and a WRITE or the AD_WRITE
  // of a rewrite a valid entry.
  assign op_form_ok = !cao_cmd_op_valid || (cao_cmd_op.dst.bank == '0
      && cao_cmd_op.width_log2 == 2'd0 && cao_cmd_op.op <= SOP_HIT_QUERY
      && (!(cao_cmd_op.op inside {SOP_WRITE, SOP_AD_WRITE}) || cao_cmd_op.valid == 4'b0001)
      && (cao_cmd_op.op != SOP_MOVE && cao_cmd_op.op != SOP_CHECK || cao_cmd_op.src.bank == '0));

  // A successful command commits once, at its commit_seq. A failed one
  // changes no entry, and one refused at the descent issues nothing.
  always_comb begin
    commit_ok = 1'b1;
    if (cao_cmd_done) begin
      if (cao_cmd_result.status == ST_OK) begin
        commit_ok = commit_count_q == 3'd1 && cao_cmd_result_stamped
            && cao_cmd_result.commit_seq == seq_t'(commit_stamp_q);
      end else begin
        commit_ok = commit_count_q == '0 && !bank_ops_q && !committed_q;
        if (cao_cmd_result.status != ST_SHADOW_ERROR) begin
          commit_ok = commit_ok && !any_op_q && !cao_cmd_result_stamped;
        end
      end
    end
  end

  // Status from the record at acceptance. A CHECK that fails ahead of the
  // commit fails the command, the hop's CHECK after it does not.
  always_comb begin
    status_ok = 1'b1;
    if (cao_cmd_done) begin
      if (!busy_q) begin
        status_ok = 1'b0;
      end else if (command_kind_q == KIND_INSERT && !command_present_q && command_full_q) begin
        status_ok = cao_cmd_result.status == ST_TABLE_FULL;
      end else if (command_kind_q != KIND_INSERT && !command_present_q) begin
        status_ok = cao_cmd_result.status == ST_KEY_MISSING;
      end else if (check_error_q) begin
        status_ok = cao_cmd_result.status == ST_SHADOW_ERROR;
      end else begin
        status_ok = cao_cmd_result.status == ST_OK;
      end
    end
  end

  // Moves of a command within the longest chain before or after it
  logic [LEN_W:0] chain_after;

  assign chain_after = longest_chain(record_next);
  assign move_cap_ok = !cao_cmd_done
      || moves_q <= MOVE_CNT_W'((chain_before_q > chain_after) ? chain_before_q : chain_after);
  assign move_count_ok = !cao_cmd_done
      || cao_cmd_result.moves == ((cao_cmd_result.status == ST_OK) ? moves_q : '0);

  assign done_bound_ok = !busy_q || age_q <= cycle_t'(DONE_BOUND);

  // IDLE TABLE
  // With no command and no answer in flight, the free slots form one run,
  // the pool, no entry is valid twice, and every stored route meets the
  // distance invariant.
  logic [SLOT_COUNT_W-1:0] pool_first;
  logic pool_found;
  logic pool_closed;
  logic [SLOTS-1:0] above;

  assign quiet = started_q && cao_cmd_idle && !busy_q && answer_count_q == '0 && !cao_cmd_op_valid;

  always_comb begin
    pool_first = SLOT_COUNT_W'(SLOTS);
    pool_found = 1'b0;
    pool_closed = 1'b0;
    pool_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!array_q[slot].valid) begin
        if (!pool_found) pool_first = SLOT_COUNT_W'(slot);
        if (pool_closed) pool_ok = 1'b0;
        pool_found = 1'b1;
      end else if (pool_found) begin
        pool_closed = 1'b1;
      end
    end
    if (copy_pairs != '0) pool_ok = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      above[slot] = SLOT_COUNT_W'(slot) < pool_first;
    end
  end

  // D(p): prefix ancestors plus the longest chain down from p. B(p): the
  // above-pool ancestors above the pool, the most below-pool descendants
  // on one chain below it.
  always_comb begin
    distance_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [LEN_W:0] ancestors;
      logic [LEN_W:0] ancestors_above;
      logic [LEN_W:0] weight;
      logic [LEN_W:0] below_most;
      ancestors = '0;
      ancestors_above = '0;
      weight = '0;
      below_most = '0;
      for (int other = 0; other < SLOTS; other++) begin
        if (array_q[other].valid && covers(
                array_q[other].route, array_q[slot].route
            ) && array_q[other].route != array_q[slot].route) begin
          ancestors = ancestors + 1'b1;
          if (above[other]) ancestors_above = ancestors_above + 1'b1;
        end
      end
      for (int bottom = 0; bottom < SLOTS; bottom++) begin
        logic [LEN_W:0] down;
        logic [LEN_W:0] down_below;
        down = '0;
        down_below = '0;
        if (array_q[bottom].valid && covers(array_q[slot].route, array_q[bottom].route)) begin
          for (int middle = 0; middle < SLOTS; middle++) begin
            if (array_q[middle].valid && covers(
                    array_q[slot].route, array_q[middle].route
                ) && covers(
                    array_q[middle].route, array_q[bottom].route
                )) begin
              down = down + 1'b1;
              if (!above[middle] && array_q[middle].route != array_q[slot].route) begin
                down_below = down_below + 1'b1;
              end
            end
          end
        end
        if (down > weight) weight = down;
        if (down_below > below_most) below_most = down_below;
      end
      if (array_q[slot].valid) begin
        if (above[slot] && 2 * ancestors_above > ancestors + weight) distance_ok = 1'b0;
        if (!above[slot] && 2 * below_most > ancestors + weight) distance_ok = 1'b0;
      end
    end
  end

  // PROPERTIES
  logic checks_ok;

  assign checks_ok = order_ok && no_loss_ok && no_ghost_ok && one_copy_ok && op_form_ok
      && commit_ok && status_ok && move_cap_ok && move_count_ok && done_bound_ok
      && (!quiet || pool_ok);

  route_chain_order :
  assert property (@(posedge clk) !rst_n || order_ok);
  route_no_loss :
  assert property (@(posedge clk) !rst_n || no_loss_ok);
  route_no_ghost :
  assert property (@(posedge clk) !rst_n || no_ghost_ok);
  route_one_copy :
  assert property (@(posedge clk) !rst_n || one_copy_ok);
  route_op_form :
  assert property (@(posedge clk) !rst_n || op_form_ok);
  route_commit_once :
  assert property (@(posedge clk) !rst_n || commit_ok);
  route_status :
  assert property (@(posedge clk) !rst_n || status_ok);
  route_move_cap :
  assert property (@(posedge clk) !rst_n || move_cap_ok);
  route_move_count :
  assert property (@(posedge clk) !rst_n || move_count_ok);
  route_done_bound :
  assert property (@(posedge clk) !rst_n || done_bound_ok);
  route_pool_run :
  assert property (@(posedge clk) !rst_n || !quiet || pool_ok);
  route_distance :
  assert property (@(posedge clk) !rst_n || !quiet || !pool_found || distance_ok);

  // Writer model state. Every operation the engine counts in flight is held
  // on its port or queued for an answer, and the waits stay within the pace.
  logic writer_model_ok;

  assign writer_model_ok = int'(u_cao.u_ops.in_flight) == int'(answer_count_q)
      + int'(cao_cmd_op_valid) && ready_wait_q <= cycle_t'(READY_WAIT)
      && answer_age_q <= cycle_t'(ANSWER_WAIT) && answer_count_q <= (INDEX_W + 1)'(DEPTH);

`ifdef SOL_FV_ROUTE_PARTS
  route_writer_model :
  assert property (@(posedge clk) !rst_n || writer_model_ok);
`endif

`ifndef FORMAL
  // SIMULATION FORMS
  sva_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(array_q) |-> order_ok);
  sva_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      array_q
  ) || $changed(
      expected_live
  ) |-> no_loss_ok && no_ghost_ok);
  sva_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(array_q) |-> one_copy_ok);
  sva_op_form :
  assert property (@(posedge clk) disable iff (!rst_n) cao_cmd_op_valid |-> op_form_ok);
  sva_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cao_cmd_done |-> commit_ok && status_ok && move_count_ok);
  sva_move_cap :
  assert property (@(posedge clk) disable iff (!rst_n) cao_cmd_done |-> move_cap_ok);
  sva_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_accept |=> ##[0:DONE_BOUND] cao_cmd_done);
  sva_pool_run :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> pool_ok);
  sva_distance :
  assert property (@(posedge clk) disable iff (!rst_n) quiet && pool_found |-> distance_ok);
  sva_writer_model :
  assert property (@(posedge clk) disable iff (!rst_n) writer_model_ok);
`endif

  // COVER
  logic [SLOT_COUNT_W-1:0] live_now;
  logic done_ok;

  assign live_now = live_count(record_q);
  assign done_ok = rst_n && cao_cmd_done && cao_cmd_result.status == ST_OK;

  cover_insert_done :
  cover property (@(posedge clk) done_ok && command_kind_q == KIND_INSERT);
  cover_missing_done :
  cover property (@(posedge clk) rst_n && cao_cmd_done && cao_cmd_result.status == ST_KEY_MISSING);
  cover_case_one_moves :
  cover property (@(posedge clk) done_ok && command_kind_q == KIND_INSERT && ancestor_moved_q
      && moves_q >= MOVE_CNT_W'(2));
  cover_case_two_move :
  cover property (@(posedge clk) done_ok && command_kind_q == KIND_INSERT && descendant_moved_q);
  cover_delete_ripple :
  cover property (@(posedge clk) done_ok && command_kind_q == KIND_DELETE && ripple_moved_q);
  cover_restore_hop :
  cover property (@(posedge clk) done_ok && command_kind_q == KIND_DELETE && hop_moved_q);
  cover_table_full :
  cover property (@(posedge clk) rst_n && cao_cmd_done && cao_cmd_result.status == ST_TABLE_FULL);
  cover_rewrite :
  cover property (@(posedge clk) done_ok && command_kind_q == KIND_INSERT && command_present_q);

`ifndef FORMAL
  // Simulation only
  cover_second_command :
  cover property (@(posedge clk) rst_n && request_accept && live_now != '0);
  cover_query_hit :
  cover property (@(posedge clk) rst_n && cao_cmd_done && command_kind_q == KIND_QUERY
      && cao_cmd_result.hit);
  cover_distance_lapse :
  cover property (@(posedge clk) rst_n && quiet && pool_found && !distance_ok);
`endif

`ifdef FORMAL
  // RESET
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_start_q <= 1'b0;
  end

  always_comb begin
    if (formal_start_q) assume (!rst_n);
  end

`ifdef SOL_FV_ROUTE_STREAM
  // SHORT COMMAND STREAM
  // Inserts and deletes back to back, over the nine prefixes /0, 0/1, 1/1,
  // 00/2, 01/2, 000/3, 001/3, 0000/4 and 0001/4, with no reset after the
  // first, so that the depth goes to commands.
  logic sample_key;

  assign sample_key = request_len <= LEN_W'(1)
      || (cmd_addr & addr_mask(request_len - LEN_W'(1))) == '0;

  always_comb begin
    if (!formal_start_q) assume (rst_n);
    assume (cmd_valid);
    assume (cmd_kind == 2'd0 || cmd_kind == 2'd1);
    assume (sample_key);
    assume (cmd_len <= 3'(ADDR_W));
  end
`endif

`ifdef SOL_FV_ROUTE_SCRIPT
  // COMMAND SCRIPTS
  // One command sequence, taken back to back. The move script builds the
  // chain /0 to 0000/4 with Case I moves and a rewrite of 000/3, deletes /0
  // with a ripple and 0/1 with a restore hop, and ends with a Case II insert
  // of /0. The fill script inserts the eight /3 routes and then /0, which
  // finds the table full.
  localparam int SCRIPT_LENGTH = 9;

  typedef struct packed {
    logic              delete;
    logic [2:0]        len;
    logic [ADDR_W-1:0] addr;
  } script_step_t;

  function automatic script_step_t script_step(int index);
`ifdef SOL_FV_ROUTE_SCRIPT_FILL
    if (index < 8) return '{delete: 1'b0, len: 3'd3, addr: ADDR_W'(index << 1)};
    return '{delete: 1'b0, len: 3'd0, addr: 4'b0000};
`else
    case (index)
      0, 8: return '{delete: 1'b0, len: 3'd0, addr: 4'b0000};
      1: return '{delete: 1'b0, len: 3'd1, addr: 4'b0000};
      2: return '{delete: 1'b0, len: 3'd2, addr: 4'b0000};
      3, 4: return '{delete: 1'b0, len: 3'd3, addr: 4'b0000};
      5: return '{delete: 1'b0, len: 3'd4, addr: 4'b0000};
      6: return '{delete: 1'b1, len: 3'd0, addr: 4'b0000};
      default: return '{delete: 1'b1, len: 3'd1, addr: 4'b0000};
    endcase
`endif
  endfunction

  logic [3:0] script_index_q;
  script_step_t script_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      script_index_q <= '0;
    end else if (request_accept) begin
      script_index_q <= script_index_q + 1'b1;
    end
  end

  assign script_now = script_step(int'(script_index_q));

  always_comb begin
    if (!formal_start_q) assume (rst_n);
    if (script_index_q < 4'(SCRIPT_LENGTH)) begin
      assume (cmd_valid && cmd_kind == {1'b0, script_now.delete} && cmd_len == script_now.len
          && cmd_addr == script_now.addr);
    end else begin
      assume (!cmd_valid);
    end
  end

  cover_script_end :
  cover property (@(posedge clk) script_index_q == 4'(SCRIPT_LENGTH) && quiet);
`endif
`endif

endmodule
