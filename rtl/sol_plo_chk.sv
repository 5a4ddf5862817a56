// Assertions of the ACL engine on its bounds, operations and slots.
module sol_plo_chk
  import sol_pkg::*;
#(
    parameter  int POSITION_W = 12,
    localparam int NUM_BOUNDS = NUM_CLASSES + 2
) (
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            cmd_plo_req_valid,
    input logic                                                            plo_cmd_req_ready,
    input engine_cmd_t                                                     cmd_plo_req,
    input logic                                                            plo_cmd_done,
    input engine_result_t                                                  plo_cmd_result,
    input logic                                                            plo_cmd_result_stamped,
    input logic                                                            plo_cmd_op_valid,
    input logic                                                            cmd_plo_op_ready,
    input slot_op_t                                                        plo_cmd_op,
    input logic                                                            cmd_plo_resp_valid,
    input slot_resp_t                                                      cmd_plo_resp,
    input bank_map_t                                                       bankmap_plo_map,
    input logic                                                            cmd_plo_renumber_valid,
    input renumber_t                                                       cmd_plo_renumber,
    input logic                                                            plo_cmd_renumber_busy,
    input route_pos_t     [           1:0]                                 plo_cmd_pool_first,
    input route_pos_t     [           1:0]                                 plo_cmd_pool_end,
    input logic           [           1:0]                                 plo_cmd_table_used,
    input logic           [           1:0][NUM_BOUNDS-1:0][POSITION_W-1:0] table_bound,
    input logic           [           1:0][POSITION_W-1:0]                 live_count_q,
    input logic                                                            request_read,
    input logic                                                            map_live,
    input logic                                                            map_table_a6,
    input logic           [   CLASS_W-1:0]                                 map_class,
    input logic           [POSITION_W-1:0]                                 map_position,
    input logic                                                            map_read_en,
    input logic                                                            map_write_en,
    input logic           [ RULE_ID_W-1:0]                                 map_write_id,
    input logic                                                            map_write_table_a6,
    input logic                                                            map_live_en,
    input logic           [ RULE_ID_W-1:0]                                 map_live_id,
    input logic                                                            map_live_value,
    input logic                                                            scan_write_en,
    input logic                                                            scan_write_table_a6,
    input logic           [   CLASS_W-1:0]                                 scan_write_class,
    input logic           [POSITION_W-1:0]                                 scan_write_position,
    input logic           [ RULE_ID_W-1:0]                                 scan_next_id
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int POOL_START = NUM_CLASSES / 2;
  localparam int POOL_END = POOL_START + 1;
  localparam logic [MOVE_CNT_W-1:0] MAX_INSERT_MOVES = MOVE_CNT_W'(NUM_CLASSES / 2 - 1);
  localparam logic [MOVE_CNT_W-1:0] MAX_DELETE_MOVES = MOVE_CNT_W'(NUM_CLASSES / 2);
  localparam int MAX_IN_FLIGHT = 8;
  localparam int NUM_RULES = 1 << RULE_ID_W;
  localparam int SCAN_LIMIT = 2 * NUM_RULES + 2;  // cycles of a renumber with every id live
  localparam int SCAN_COUNT_W = $clog2(SCAN_LIMIT + 1);

  typedef logic [POSITION_W-1:0] position_t;
  typedef position_t [NUM_BOUNDS-1:0] bounds_t;

  function automatic position_t bank_entries(int index);
    return position_t'(BANK_ROWS >> table_width_log2((index == 1) ? TBL_A6 : TBL_A4));
  endfunction

  // Class c of the upper half lies in [top[c], top[c+1]) and of the lower
  // half in [bottom[c-1], bottom[c]), which are bounds c and c + 1 of the
  // upper half and c + 1 and c + 2 of the lower.
  function automatic logic in_class(bounds_t bounds, logic [CLASS_W-1:0] acl_class,
                                    position_t position);
    int first;
    first = int'(acl_class) + int'(acl_class[CLASS_W-1]);
    return bounds[first] <= position && position < bounds[first+1];
  endfunction

  logic out_of_reset_q;
  logic request_accept;
  logic op_accept;
  logic request_open_q;
  logic [3:0] ops_open_q;  // accepted and not yet answered
  logic [3:0] checks_open_q;
  logic op_held_q;  // the operation on the port was there and waiting a cycle ago
  logic op_is_write;
  logic op_seen_q;
  logic check_failed_q;
  opcode_e request_opcode_q;
  table_e request_table_q;
  logic move_seen_q;
  slot_t last_move_src_q;
  slot_t last_move_dst_q;
  table_e op_table;
  logic op_has_src;
  logic op_has_dst;
  logic bounds_ordered;
  logic counts_match;
  logic slots_in_table;
  logic request_read_q;
  logic [1:0] renumber_q;  // tables renumbered at the last edge
  logic [1:0] renumber_grow_q;
  logic [1:0] drop_q;  // tables dropped at the last edge
  logic [1:0] dropped_q;  // tables of the last pulse's drop
  logic scan_busy_q;
  logic scan_ended;
  logic [NUM_RULES-1:0] shadow_live_q;
  logic [NUM_RULES-1:0] shadow_a6_q;
  logic [1:0][RULE_ID_W:0] shadow_count;  // live ids per table
  bounds_t [1:0] past_bound_q;
  logic bounds_renumbered;
  logic [1:0] shrink_in_pool;
  logic [1:0] grow_fits;
  logic [1:0][POSITION_W-1:0] entry_count;
  logic [SCAN_COUNT_W-1:0] scan_cycles_q;

  assign request_accept = cmd_plo_req_valid && plo_cmd_req_ready;
  assign op_accept = plo_cmd_op_valid && cmd_plo_op_ready;
  assign op_is_write = plo_cmd_op.op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE};

  // The assertions are disabled by this flop rather than by rst_n, so that
  // rst_n is never used as data next to its use as an asynchronous reset.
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
      request_opcode_q <= OP_ACL_INSERT;
      request_table_q <= TBL_A4;
      last_move_src_q <= '0;
      last_move_dst_q <= '0;
    end else begin
      if (request_accept) begin
        request_open_q <= 1'b1;
        request_opcode_q <= cmd_plo_req.opcode;
        request_table_q <= cmd_plo_req.table_id;
        op_seen_q <= 1'b0;
        check_failed_q <= 1'b0;
        move_seen_q <= 1'b0;
      end else if (plo_cmd_done) begin
        request_open_q <= 1'b0;
      end
      // Answers come in issue order and every CHECK goes before any write,
      // so an answer while CHECKs are open is a CHECK's.
      ops_open_q <= ops_open_q + 4'(op_accept) - 4'(cmd_plo_resp_valid);
      checks_open_q <= checks_open_q + 4'(op_accept && plo_cmd_op.op == SOP_CHECK)
          - 4'(cmd_plo_resp_valid && checks_open_q != '0);
      op_held_q <= plo_cmd_op_valid && !cmd_plo_op_ready;
      if (cmd_plo_resp_valid && checks_open_q != '0 && cmd_plo_resp.status == SOP_SHADOW_ERR) begin
        check_failed_q <= 1'b1;
      end
      if (op_accept) begin
        op_seen_q <= 1'b1;
        if (plo_cmd_op.op == SOP_MOVE) begin
          move_seen_q <= 1'b1;
          last_move_src_q <= plo_cmd_op.src;
          last_move_dst_q <= plo_cmd_op.dst;
        end
      end
    end
  end

  // RENUMBER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_read_q <= 1'b0;
      renumber_q <= '0;
      renumber_grow_q <= '0;
      drop_q <= '0;
      dropped_q <= '0;
      scan_busy_q <= 1'b0;
      past_bound_q <= '0;
      scan_cycles_q <= '0;
    end else begin
      request_read_q <= request_read;
      renumber_q <= cmd_plo_renumber_valid ? cmd_plo_renumber.en : '0;
      renumber_grow_q <= cmd_plo_renumber.grow;
      drop_q <= cmd_plo_renumber_valid ? cmd_plo_renumber.drop : '0;
      if (cmd_plo_renumber_valid) begin
        dropped_q <= cmd_plo_renumber.drop;
      end
      scan_busy_q  <= plo_cmd_renumber_busy;
      past_bound_q <= table_bound;
      if (!plo_cmd_renumber_busy) begin
        scan_cycles_q <= '0;
      end else if (scan_cycles_q != SCAN_COUNT_W'(SCAN_LIMIT)) begin
        scan_cycles_q <= scan_cycles_q + 1'b1;
      end
    end
  end

  always_comb begin
    bounds_renumbered = 1'b1;
    for (int index = 0; index < 2; index++) begin
      for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
        position_t expected;
        expected = past_bound_q[index][bound];
        if (drop_q[index]) begin
          expected = '0;
        end else if (renumber_q[index] && bound >= POOL_END) begin
          expected = renumber_grow_q[index] ? expected + bank_entries(index) :
              expected - bank_entries(index);
        end
        if (table_bound[index][bound] != expected) begin
          bounds_renumbered = 1'b0;
        end
      end
    end
  end

  assign scan_ended = scan_busy_q && !plo_cmd_renumber_busy;

  // RULE MAP SHADOW
  // Live bits and tables as the engine writes them, to count the live ids
  // of each table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live_q <= '0;
      shadow_a6_q   <= '0;
    end else begin
      if (map_live_en) begin
        shadow_live_q[map_live_id] <= map_live_value;
      end
      if (map_write_en) begin
        shadow_a6_q[map_write_id] <= map_write_table_a6;
      end
    end
  end

  always_comb begin
    shadow_count = '0;
    for (int id = 0; id < NUM_RULES; id++) begin
      if (shadow_live_q[id]) begin
        shadow_count[shadow_a6_q[id]] = shadow_count[shadow_a6_q[id]] + 1'b1;
      end
    end
  end

  // A leaving bank lies wholly in the pool, and a joining one fits the array.
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      shrink_in_pool[index] = table_bound[index][POOL_END] - table_bound[index][POOL_START] >=
          bank_entries(index);
      grow_fits[index] = int'(table_bound[index][NUM_BOUNDS-1]) + int'(bank_entries(index)) <=
          (NUM_ROWS >> table_width_log2((index == 1) ? TBL_A6 : TBL_A4));
    end
  end

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      table_e table_id;
      table_id = (index == 1) ? TBL_A6 : TBL_A4;
      entry_count[index] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bankmap_plo_map[bank].assigned && bankmap_plo_map[bank].table_id == table_id) begin
          entry_count[index] = entry_count[index] + bank_entries(index);
        end
      end
    end
  end

  // TABLE STATE
  always_comb begin
    bounds_ordered = 1'b1;
    counts_match   = 1'b1;
    for (int index = 0; index < 2; index++) begin
      if (table_bound[index][0] != '0) begin
        bounds_ordered = 1'b0;
      end
      for (int bound = 0; bound < NUM_BOUNDS - 1; bound++) begin
        if (table_bound[index][bound] > table_bound[index][bound+1]) begin
          bounds_ordered = 1'b0;
        end
      end
      if (live_count_q[index] != table_bound[index][POOL_START] + table_bound[index][NUM_BOUNDS-1]
          - table_bound[index][POOL_END]) begin
        counts_match = 1'b0;
      end
    end
  end

  // SLOT RANGE
  assign op_table = (plo_cmd_op.width_log2 == 2'd2) ? TBL_A6 : TBL_A4;
  assign op_has_src = plo_cmd_op.op inside {SOP_CHECK, SOP_MOVE};
  assign op_has_dst = plo_cmd_op.op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE,
      SOP_HIT_QUERY, SOP_CHECK};

  always_comb begin
    slots_in_table = 1'b1;
    if (op_has_dst && !(bankmap_plo_map[plo_cmd_op.dst.bank].assigned
        && bankmap_plo_map[plo_cmd_op.dst.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
    if (op_has_src && !(bankmap_plo_map[plo_cmd_op.src.bank].assigned
        && bankmap_plo_map[plo_cmd_op.src.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
    if (plo_cmd_op.retire_moved && !(bankmap_plo_map[plo_cmd_op.moved_to.bank].assigned
        && bankmap_plo_map[plo_cmd_op.moved_to.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
  end

  // Set at the first clock edge; a checker variable, so a start value is fine
  bit ticked_q;
  initial ticked_q = 1'b0;
  always @(posedge clk) ticked_q <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  // A design that starts from random values has not applied its reset
  // before the first clock edge
  default disable iff (!out_of_reset_q || !ticked_q);

  // BOUNDS
  a_bounds_ordered :
  assert property (bounds_ordered);

  a_live_count :
  assert property (counts_match);

  a_used :
  assert property (plo_cmd_table_used[0] == (live_count_q[0] != '0)
      && plo_cmd_table_used[1] == (live_count_q[1] != '0));

  a_pool_ports :
  assert property (plo_cmd_pool_first[0] == route_pos_t'(table_bound[0][POOL_START])
      && plo_cmd_pool_first[1] == route_pos_t'(table_bound[1][POOL_START])
      && plo_cmd_pool_end[0] == route_pos_t'(table_bound[0][POOL_END])
      && plo_cmd_pool_end[1] == route_pos_t'(table_bound[1][POOL_END]));

  // The map switches before the renumber, so the sizes agree only once the
  // bounds have moved. A command never runs in between.
  a_table_size :
  assert property (request_open_q |-> table_bound[request_table_q == TBL_A6][NUM_BOUNDS-1]
      == entry_count[request_table_q == TBL_A6]);

  // RENUMBER
  a_renumber_idle :
  assert property (cmd_plo_renumber_valid |-> !request_open_q && !cmd_plo_req_valid
      && !plo_cmd_renumber_busy);

  a_renumber_no_request :
  assert property (plo_cmd_renumber_busy |-> !request_open_q && !cmd_plo_req_valid);

  a_renumber_busy :
  assert property (cmd_plo_renumber_valid |=> plo_cmd_renumber_busy);

  a_renumber_bounds :
  assert property (renumber_q != '0 || drop_q != '0 |-> bounds_renumbered);

  // A dropped table is no longer renumbered, and the other one may be.
  a_drop_alone :
  assert property (cmd_plo_renumber_valid |-> (cmd_plo_renumber.drop & cmd_plo_renumber.en) == '0);

  a_drop_dead :
  assert property (scan_ended && dropped_q[0] |-> shadow_count[0] == '0);

  a_drop_dead_a6 :
  assert property (scan_ended && dropped_q[1] |-> shadow_count[1] == '0);

  // The drop scan clears the live bits after the count has gone to zero.
  a_live_ids :
  assert property (!plo_cmd_renumber_busy |-> shadow_count[0] == (RULE_ID_W + 1)'(live_count_q[0])
      && shadow_count[1] == (RULE_ID_W + 1)'(live_count_q[1]));

  a_renumber_shrink :
  assert property (cmd_plo_renumber_valid && cmd_plo_renumber.en[0] && !cmd_plo_renumber.grow[0]
      |-> shrink_in_pool[0]);

  a_renumber_shrink_a6 :
  assert property (cmd_plo_renumber_valid && cmd_plo_renumber.en[1] && !cmd_plo_renumber.grow[1]
      |-> shrink_in_pool[1]);

  a_renumber_grow :
  assert property (cmd_plo_renumber_valid && cmd_plo_renumber.en[0] && cmd_plo_renumber.grow[0]
      |-> grow_fits[0]);

  a_renumber_grow_a6 :
  assert property (cmd_plo_renumber_valid && cmd_plo_renumber.en[1] && cmd_plo_renumber.grow[1]
      |-> grow_fits[1]);

  a_scan_length :
  assert property (scan_cycles_q < SCAN_COUNT_W'(SCAN_LIMIT));

  // A rewritten position lies in its class under the moved bounds, and every
  // live id the engine reads agrees with the bounds.
  a_scan_write_in_class :
  assert property (scan_write_en |-> in_class(
      table_bound[scan_write_table_a6], scan_write_class, scan_write_position
  ));

  // A command that met a failed move leaves its table frozen, with rule map
  // places that the bounds no longer follow. Its drop clears the mark.
  logic [1:0] stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      if (request_open_q && cmd_plo_resp_valid && (cmd_plo_resp.status == SOP_SKIPPED
          || (cmd_plo_resp.status == SOP_SHADOW_ERR && checks_open_q == '0))) begin
        stale_q[request_table_q==TBL_A6] <= 1'b1;
      end
      if (cmd_plo_renumber_valid) begin
        stale_q <= stale_q & ~cmd_plo_renumber.drop;
      end
    end
  end

  a_map_in_class :
  assert property (request_read_q && map_live && !stale_q[map_table_a6] |-> in_class(
      table_bound[map_table_a6], map_class, map_position
  ));

  // REQUESTS
  a_handshake_known :
  assert property (!$isunknown(
      {
        cmd_plo_req_valid,
        plo_cmd_req_ready,
        plo_cmd_done,
        plo_cmd_op_valid,
        cmd_plo_op_ready,
        cmd_plo_resp_valid
      }
  ));

  // Ready rises with done, so a request can follow in the done cycle.
  a_ready_idle :
  assert property (plo_cmd_req_ready |-> !request_open_q || plo_cmd_done);

  a_done_requested :
  assert property (plo_cmd_done |-> request_open_q);

  a_done_pulse :
  assert property (plo_cmd_done |=> !plo_cmd_done);

  a_result_stamped :
  assert property (plo_cmd_done |-> plo_cmd_result_stamped == op_seen_q);

  a_result_known :
  assert property (plo_cmd_done |-> !$isunknown({plo_cmd_result, plo_cmd_result_stamped}));

  a_move_bound :
  assert property (plo_cmd_done |-> plo_cmd_result.moves <= ((request_opcode_q == OP_ACL_INSERT)
      ? MAX_INSERT_MOVES : MAX_DELETE_MOVES));

  // SLOT OPERATIONS
  a_op_in_request :
  assert property (plo_cmd_op_valid |-> request_open_q);

  a_ops_bound :
  assert property (ops_open_q <= 4'(MAX_IN_FLIGHT));

  a_op_stable :
  assert property (plo_cmd_op_valid && !cmd_plo_op_ready |=> plo_cmd_op_valid && $stable(
      plo_cmd_op
  ));

  a_resp_expected :
  assert property (cmd_plo_resp_valid |-> ops_open_q != '0);

  // A CHECK already on the port when another one fails may still go.
  a_op_after_failure :
  assert property (plo_cmd_op_valid && !op_held_q |-> !check_failed_q);

  a_write_after_checks :
  assert property (op_accept && op_is_write |-> checks_open_q == '0 && !check_failed_q);

  a_done_answered :
  assert property (plo_cmd_done |-> ops_open_q == '0 && !plo_cmd_op_valid);

  a_op_known :
  assert property (plo_cmd_op_valid |-> !$isunknown(plo_cmd_op));

  a_op_width :
  assert property (plo_cmd_op_valid |-> plo_cmd_op.width_log2 == table_width_log2(
      request_table_q
  ) && request_table_q inside {TBL_A4, TBL_A6});

  a_op_in_table :
  assert property (plo_cmd_op_valid |-> slots_in_table);

  a_write_valid :
  assert property (plo_cmd_op_valid && plo_cmd_op.op == SOP_WRITE |->
      plo_cmd_op.valid == ((request_table_q == TBL_A6) ? 4'b1111 : 4'b0011));

  // A retiring operation overwrites the source of the last move and names
  // the place that source was copied to.
  a_retire_chain :
  assert property (plo_cmd_op_valid && plo_cmd_op.retire_moved |->
      move_seen_q && plo_cmd_op.dst == last_move_src_q && plo_cmd_op.moved_to == last_move_dst_q);

  // RULE MAP
  a_map_port :
  assert property (!(map_read_en && map_write_en));

  // The scan's id counter is control state, so reset must leave it known.
  a_scan_counter_known :
  assert property (!$isunknown(scan_next_id));

endmodule

bind sol_plo sol_plo_chk #(
    .POSITION_W(POSITION_W)
) u_plo_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_plo_req_valid     (cmd_plo_req_valid),
    .plo_cmd_req_ready     (plo_cmd_req_ready),
    .cmd_plo_req           (cmd_plo_req),
    .plo_cmd_done          (plo_cmd_done),
    .plo_cmd_result        (plo_cmd_result),
    .plo_cmd_result_stamped(plo_cmd_result_stamped),
    .plo_cmd_op_valid      (plo_cmd_op_valid),
    .cmd_plo_op_ready      (cmd_plo_op_ready),
    .plo_cmd_op            (plo_cmd_op),
    .cmd_plo_resp_valid    (cmd_plo_resp_valid),
    .cmd_plo_resp          (cmd_plo_resp),
    .bankmap_plo_map       (bankmap_plo_map),
    .cmd_plo_renumber_valid(cmd_plo_renumber_valid),
    .cmd_plo_renumber      (cmd_plo_renumber),
    .plo_cmd_renumber_busy (plo_cmd_renumber_busy),
    .plo_cmd_pool_first    (plo_cmd_pool_first),
    .plo_cmd_pool_end      (plo_cmd_pool_end),
    .plo_cmd_table_used    (plo_cmd_table_used),
    .table_bound           (table_bound),
    .live_count_q          (live_count_q),
    .request_read          (request_read),
    .map_live              (map_live),
    .map_table_a6          (map_table_a6),
    .map_class             (map_class),
    .map_position          (map_position),
    .map_read_en           (map_read_en),
    .map_write_en          (map_write_en),
    .map_write_id          (map_write_id),
    .map_write_table_a6    (map_write_table_a6),
    .map_live_en           (map_live_en),
    .map_live_id           (map_live_id),
    .map_live_value        (map_live_value),
    .scan_write_en         (scan_write_en),
    .scan_write_table_a6   (scan_write_table_a6),
    .scan_write_class      (scan_write_class),
    .scan_write_position   (scan_write_position),
    .scan_next_id          (u_scan.next_id_q)
);
