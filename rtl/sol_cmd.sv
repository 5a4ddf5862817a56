// Command intake, checks and in-order dispatch with completions.
module sol_cmd
  import sol_pkg::*;
  import sol_cmd_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         s_axis_cmd_tvalid,
    output logic                                         s_axis_cmd_tready,
    input  logic           [     CMD_W-1:0]              s_axis_cmd_tdata,
    input  logic                                         s_axis_cmd_tlast,
    output logic                                         m_axis_cpl_tvalid,
    input  logic                                         m_axis_cpl_tready,
    output logic           [     CPL_W-1:0]              m_axis_cpl_tdata,
    input  logic                                         writer_cmd_init_done,
    output logic                                         cmd_writer_op_valid,
    input  logic                                         writer_cmd_op_ready,
    output slot_op_t                                     cmd_writer_op,
    input  logic                                         writer_cmd_resp_valid,
    input  slot_resp_t                                   writer_cmd_resp,
    input  seq_t                                         writer_cmd_search_seq,
    input  logic                                         writer_cmd_squash,
    output logic                                         cmd_writer_squash_clear,
    input  logic           [ NUM_BANKS-1:0][ROW_IDX_W:0] writer_cmd_valid_count,
    output logic                                         cmd_bankmap_move_valid,
    input  logic                                         bankmap_cmd_move_ready,
    output bank_idx_t                                    cmd_bankmap_move_bank,
    output logic           [           2:0]              cmd_bankmap_move_dest,
    output bank_idx_t                                    cmd_bankmap_move_rank,
    input  logic                                         bankmap_cmd_move_done,
    input  seq_t                                         bankmap_cmd_move_stamp,
    input  bank_map_t                                    bankmap_cmd_map,
    output logic           [NUM_TABLES-1:0]              cmd_csr_table_managed,
    output logic           [NUM_TABLES-1:0]              cmd_csr_table_frozen,
    output logic           [NUM_TABLES-1:0]              cmd_csr_update,
    output logic                                         cmd_csr_error,
    output logic                                         cmd_csr_busy,
    output logic                                         cmd_plo_req_valid,
    input  logic                                         plo_cmd_req_ready,
    output engine_cmd_t                                  cmd_plo_req,
    input  logic                                         plo_cmd_done,
    input  engine_result_t                               plo_cmd_result,
    input  logic                                         plo_cmd_result_stamped,
    input  logic                                         plo_cmd_op_valid,
    output logic                                         cmd_plo_op_ready,
    input  slot_op_t                                     plo_cmd_op,
    output logic                                         cmd_plo_resp_valid,
    output slot_resp_t                                   cmd_plo_resp,
    output logic                                         cmd_plo_renumber_valid,
    output renumber_t                                    cmd_plo_renumber,
    input  logic                                         plo_cmd_renumber_busy,
    input  route_pos_t     [           1:0]              plo_cmd_pool_first,       // A4, A6
    input  route_pos_t     [           1:0]              plo_cmd_pool_end,         // A4, A6
    input  logic           [           1:0]              plo_cmd_table_used,       // A4, A6
    output logic                                         cmd_cao_req_valid,
    input  logic                                         cao_cmd_req_ready,
    output engine_cmd_t                                  cmd_cao_req,
    input  logic                                         cao_cmd_done,
    input  engine_result_t                               cao_cmd_result,
    input  logic                                         cao_cmd_result_stamped,
    input  logic                                         cao_cmd_op_valid,
    output logic                                         cmd_cao_op_ready,
    input  slot_op_t                                     cao_cmd_op,
    output logic                                         cmd_cao_resp_valid,
    output slot_resp_t                                   cmd_cao_resp,
    output logic                                         cmd_cao_renumber_valid,
    output renumber_t                                    cmd_cao_renumber,
    input  logic                                         cao_cmd_renumber_busy,
    input  route_pos_t     [           1:0]              cao_cmd_pool_first,       // R4, R6
    input  route_pos_t     [           1:0]              cao_cmd_pool_end,         // R4, R6
    input  logic           [           1:0]              cao_cmd_table_used,       // R4, R6
    input  logic                                         cao_cmd_idle
);
  localparam int CPL_DEPTH = 2;
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);

  typedef enum logic [3:0] {
    DISP_IDLE,
    DISP_CHECK,
    DISP_OP,
    DISP_OP_WAIT,
    DISP_MOVE,
    DISP_MOVE_WAIT,
    DISP_ENGINE,
    DISP_ENGINE_WAIT,
    DISP_DROP,
    DISP_DROP_WAIT,
    DISP_COMPLETE
  } disp_state_e;

  disp_state_e  disp_state_q;
  disp_state_e  disp_state_next;
  logic         cpl_in_ready;
  logic         cpl_push;
  logic         cpl_room_next;

  // STAGES 1 AND 2
  // The route engine finishes its trie bookkeeping after its completion,
  // so the next command also waits for its idle flag.
  logic         intake_open;
  logic         last_accept;
  logic         decoded_valid;
  cmd_decoded_t decoded;

  assign intake_open = writer_cmd_init_done && disp_state_next == DISP_IDLE && cpl_room_next
      && cao_cmd_idle;

  sol_cmd_intake u_intake (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axis_cmd_tvalid     (s_axis_cmd_tvalid),
      .s_axis_cmd_tready     (s_axis_cmd_tready),
      .s_axis_cmd_tdata      (s_axis_cmd_tdata),
      .s_axis_cmd_tlast      (s_axis_cmd_tlast),
      .cmd_intake_open       (intake_open),
      .intake_cmd_last_accept(last_accept),
      .intake_cmd_valid_q3   (decoded_valid),
      .intake_cmd_decoded_q3 (decoded)
  );

  // STAGE 3 STATE CHECKS
  // Every earlier command has completed, so the map, the valid counts, the
  // modes and the engines' table state already hold what it left.
  logic      [NUM_TABLES-1:0] table_managed_q;
  logic      [NUM_TABLES-1:0] table_frozen_q;
  bank_idx_t                  bank_index;
  logic                       bank_owned;
  logic                       table_owns_banks;
  logic                       table_managed;
  logic                       route_engine;  // the command's engine is the route engine
  logic                       engine_query;
  logic                       route_query;
  logic                       to_engine;
  logic      [NUM_TABLES-1:0] table_used;
  logic      [NUM_TABLES-1:0] move_left;
  logic      [NUM_TABLES-1:0] move_joined;
  logic      [ NUM_REASONS:1] state_fail;
  logic      [  REASON_W-1:0] state_reason;
  logic      [  REASON_W-1:0] reason;
  logic                       frozen_fail;
  logic                       table_drop;  // TABLE_MODE raw of a frozen table

  assign bank_index = bank_idx_t'(decoded.fields.bank);
  assign bank_owned = bankmap_cmd_map[bank_index].assigned
      && bankmap_cmd_map[bank_index].table_id == decoded.fields.table_id;
  assign table_managed = table_managed_q[decoded.fields.table_id];
  assign route_engine = !decoded.fields.table_id[1];
  assign engine_query = decoded.fields.opcode == OP_HIT_QUERY && table_managed;
  assign route_query = engine_query && route_engine;
  assign to_engine = table_managed && decoded.fields.opcode inside
      {OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ACL_INSERT, OP_ACL_DELETE, OP_HIT_QUERY};
  assign table_used = {plo_cmd_table_used, cao_cmd_table_used};

  always_comb begin
    table_owns_banks = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bankmap_cmd_map[bank].assigned
          && bankmap_cmd_map[bank].table_id == decoded.fields.table_id) begin
        table_owns_banks = 1'b1;
      end
    end
  end

  // Tables a bank move leaves and joins
  always_comb begin
    move_left   = '0;
    move_joined = '0;
    if (bankmap_cmd_map[bank_index].assigned) begin
      move_left[bankmap_cmd_map[bank_index].table_id] = 1'b1;
    end
    if (decoded.fields.dest < BANK_DEST_NONE) begin
      move_joined[decoded.fields.dest[1:0]] = 1'b1;
    end
  end

  // Reason 8 of HIT_QUERY belongs to its raw form, because the managed forms
  // reuse the bank and row bits. Reasons 4 and 5 belong to the route form.
  always_comb begin
    state_fail = '0;
    state_fail[RSN_PREFIX_LEN] = route_query && decoded.prefix_len_over;
    state_fail[RSN_PREFIX_BITS] = route_query && decoded.prefix_bits_set;
    state_fail[RSN_SLOT] = decoded.query_outside && !table_managed;
    state_fail[RSN_MODE] = (decoded.fields.opcode == OP_SLOT_WRITE && table_managed)
        || ((decoded.op_route || decoded.fields.opcode inside {OP_ACL_INSERT, OP_ACL_DELETE})
        && !table_managed);
    state_fail[RSN_OWNER] = decoded.op_slot && !engine_query && !bank_owned;
    state_fail[RSN_BANK_BUSY] = decoded.fields.opcode == OP_BANK_MOVE
        && writer_cmd_valid_count[bank_index] != '0;
    state_fail[RSN_TABLE_BANKS] = decoded.fields.opcode == OP_TABLE_MODE && table_owns_banks
        && !table_drop;
  end

  // A frozen table refuses every update, query and bank move once the
  // command is well formed, ahead of every state check.
  assign state_reason = lowest_reason(state_fail);
  assign reason = (decoded.format_reason != RSN_NONE) ? decoded.format_reason
      : frozen_fail ? RSN_NONE : state_reason;

  assign frozen_fail = (decoded.fields.opcode inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE,
      OP_ACL_INSERT, OP_ACL_DELETE, OP_HIT_QUERY} && table_frozen_q[decoded.fields.table_id])
      || (decoded.fields.opcode == OP_BANK_MOVE
      && ((move_left | move_joined) & table_frozen_q) != '0);

  // The way out of a freeze keeps the table's banks, so reason 13 is waived
  // for it alone.
  assign table_drop = decoded.fields.opcode == OP_TABLE_MODE && !decoded.fields.managed
      && table_frozen_q[decoded.fields.table_id];

  // DISPATCH
  typedef struct packed {
    status_e               status;
    logic [31:0]           detail;
    seq_t                  seq;
    logic [MOVE_CNT_W-1:0] moves;
    logic                  hit;
    logic                  freeze;  // a failed move left the table frozen
    logic                  thaw;    // the engine forgot the frozen table
  } cpl_info_t;

  cpl_info_t                       cpl_q;
  cpl_info_t                       cpl_next;
  logic                            engine_req_ready;
  logic                            engine_done;
  engine_result_t                  engine_result;
  logic                            engine_result_stamped;
  logic                            move_done;
  engine_result_t                  move_result;
  logic                            move_result_stamped;
  logic                            squash_seen;
  logic                            squash_seen_q;
  logic           [MOVE_CNT_W-1:0] moved_count_q;
  slot_t                           shadow_err_slot_q;
  logic                            drop_pulse;
  logic                            drop_busy;

  // The engine of the command's table answers it.
  assign engine_req_ready = route_engine ? cao_cmd_req_ready : plo_cmd_req_ready;
  assign engine_done = route_engine ? cao_cmd_done : plo_cmd_done;
  assign engine_result = route_engine ? cao_cmd_result : plo_cmd_result;
  assign engine_result_stamped = route_engine ? cao_cmd_result_stamped : plo_cmd_result_stamped;

  always_comb begin
    disp_state_next = disp_state_q;
    case (disp_state_q)
      DISP_IDLE: begin
        if (last_accept) begin
          disp_state_next = DISP_CHECK;
        end
      end
      DISP_CHECK: begin
        if (decoded_valid) begin
          if (reason != RSN_NONE || frozen_fail) begin
            disp_state_next = DISP_COMPLETE;
          end else if (to_engine) begin
            disp_state_next = DISP_ENGINE;
          end else if (decoded.op_slot) begin
            disp_state_next = DISP_OP;
          end else if (decoded.fields.opcode == OP_BANK_MOVE) begin
            disp_state_next = DISP_MOVE;
          end else if (table_drop) begin
            disp_state_next = DISP_DROP;
          end else begin
            disp_state_next = DISP_COMPLETE;
          end
        end
      end
      DISP_OP: begin
        if (writer_cmd_op_ready) begin
          disp_state_next = DISP_OP_WAIT;
        end
      end
      DISP_OP_WAIT: begin
        if (writer_cmd_resp_valid) begin
          disp_state_next = DISP_COMPLETE;
        end
      end
      DISP_MOVE: disp_state_next = DISP_MOVE_WAIT;
      DISP_MOVE_WAIT: begin
        if (move_done) begin
          disp_state_next = DISP_COMPLETE;
        end
      end
      DISP_ENGINE: begin
        if (engine_req_ready) begin
          disp_state_next = DISP_ENGINE_WAIT;
        end
      end
      DISP_ENGINE_WAIT: begin
        if (engine_done) begin
          disp_state_next = DISP_COMPLETE;
        end
      end
      DISP_DROP: begin
        if (!drop_busy && (!route_engine || cao_cmd_idle)) begin
          disp_state_next = DISP_DROP_WAIT;
        end
      end
      DISP_DROP_WAIT: begin
        if (!drop_pulse && !drop_busy) begin
          disp_state_next = DISP_COMPLETE;
        end
      end
      DISP_COMPLETE: begin
        if (cpl_in_ready) begin
          disp_state_next = DISP_IDLE;
        end
      end
      default:   disp_state_next = DISP_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_state_q <= DISP_IDLE;
    end else begin
      disp_state_q <= disp_state_next;
    end
  end

  // A command that writes nothing commits at the first lookup not yet
  // searched, read when its checks are decided. An engine result without
  // a stamp is read the same way when the engine finishes.
  // Every step sets the completion fields through a next value that holds by
  // default, so no branch leaves a field undefined for the equivalence check.
  always_comb begin
    cpl_next = cpl_q;
    if (disp_state_q == DISP_CHECK && decoded_valid) begin
      cpl_next.status = (reason != RSN_NONE) ? ST_MALFORMED : frozen_fail ? ST_SHADOW_ERROR : ST_OK;
      cpl_next.detail = 32'(reason);
      if (reason == RSN_NONE && frozen_fail) begin
        cpl_next.detail[DETAIL_FROZEN] = 1'b1;
      end
      cpl_next.seq    = writer_cmd_search_seq;
      cpl_next.moves  = '0;
      cpl_next.hit    = 1'b0;
      cpl_next.freeze = 1'b0;
      cpl_next.thaw   = reason == RSN_NONE && table_drop;
    end else if (disp_state_q == DISP_OP_WAIT && writer_cmd_resp_valid) begin
      cpl_next.seq = writer_cmd_resp.stamp;
      if (writer_cmd_resp.status == SOP_SHADOW_ERR) begin
        cpl_next.status = ST_SHADOW_ERROR;
        cpl_next.detail = {
          16'd0, 8'(writer_cmd_resp.err_slot.bank), 8'(writer_cmd_resp.err_slot.row)
        };
      end else begin
        cpl_next.hit = decoded.fields.opcode == OP_HIT_QUERY && writer_cmd_resp.hit;
      end
    end else if (disp_state_q == DISP_MOVE_WAIT && move_done) begin
      cpl_next.status = move_result.status;
      cpl_next.detail = move_result.detail;
      cpl_next.seq = move_result_stamped ? move_result.commit_seq : writer_cmd_search_seq;
      cpl_next.moves = move_result.moves;
      cpl_next.hit = move_result.hit;
    end else if (disp_state_q == DISP_ENGINE_WAIT && engine_done) begin
      cpl_next.status = engine_result.status;
      cpl_next.detail = engine_result.detail;
      cpl_next.seq = engine_result_stamped ? engine_result.commit_seq : writer_cmd_search_seq;
      cpl_next.moves = engine_result.moves;
      cpl_next.hit    = decoded.fields.opcode == OP_HIT_QUERY && engine_result.status == ST_OK
          && engine_result.hit;
    end

    // A squashed command reports the failed move whatever its issuer says.
    if (squash_seen && ((disp_state_q == DISP_MOVE_WAIT && move_done)
        || (disp_state_q == DISP_ENGINE_WAIT && engine_done))) begin
      cpl_next.status = ST_SHADOW_ERROR;
      cpl_next.detail = {16'd0, 8'(shadow_err_slot_q.bank), 8'(shadow_err_slot_q.row)};
      cpl_next.detail[DETAIL_FREEZES] = 1'b1;
      cpl_next.moves = moved_count_q;
      cpl_next.hit = 1'b0;
      cpl_next.freeze = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_q <= '0;
    end else begin
      cpl_q <= cpl_next;
    end
  end

  // MOVE-SOURCE UPSET
  // The writer answers SKIPPED behind a failed MOVE until the command ends.
  // Only MOVEs that wrote count, and the last shadow error names the source.
  assign squash_seen = squash_seen_q || writer_cmd_squash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squash_seen_q     <= 1'b0;
      moved_count_q     <= '0;
      shadow_err_slot_q <= '0;
    end else if (disp_state_q == DISP_CHECK) begin
      squash_seen_q <= 1'b0;
      moved_count_q <= '0;
    end else begin
      if (writer_cmd_squash) begin
        squash_seen_q <= 1'b1;
      end
      if (writer_cmd_resp_valid && writer_cmd_resp.moved) begin
        moved_count_q <= moved_count_q + 1'b1;
      end
      if (writer_cmd_resp_valid && writer_cmd_resp.status == SOP_SHADOW_ERR) begin
        shadow_err_slot_q <= writer_cmd_resp.err_slot;
      end
    end
  end

  // Every operation of the command has been answered when it completes.
  assign cmd_writer_squash_clear = cpl_push && cpl_q.freeze;

  // SLOT OPERATION
  slot_t    op_slot_addr;
  slot_op_t command_op;
  logic     engine_active;
  logic     plo_active;
  logic     cao_active;
  logic     move_active;
  logic     move_op_valid;
  slot_op_t move_op;

  assign op_slot_addr.bank = bank_index;
  assign op_slot_addr.row  = row_idx_t'(decoded.fields.row);

  always_comb begin
    command_op = '0;
    command_op.dst = op_slot_addr;
    command_op.width_log2 = decoded.width_log2;
    if (decoded.fields.opcode == OP_HIT_QUERY) begin
      command_op.op = SOP_HIT_QUERY;
      command_op.hit_clear = decoded.fields.flag;
    end else if (decoded.fields.flag) begin
      command_op.op = SOP_WRITE;
      command_op.valid = MAX_GROUP'((1 << (1 << decoded.width_log2)) - 1);
      command_op.x = decoded.row_x;
      command_op.y = decoded.row_y;
      command_op.ad = decoded.fields.ad;
    end else begin
      command_op.op = SOP_INVALIDATE;
    end
  end

  // The engine of the command owns the writer port from its acceptance to
  // its result, so the writer only ever sees one issuer.
  assign engine_active = disp_state_q == DISP_ENGINE_WAIT;
  assign plo_active = engine_active && !route_engine;
  assign cao_active = engine_active && route_engine;
  assign move_active = disp_state_q == DISP_MOVE_WAIT;
  assign cmd_writer_op_valid = disp_state_q == DISP_OP || (plo_active && plo_cmd_op_valid)
      || (cao_active && cao_cmd_op_valid) || (move_active && move_op_valid);
  assign cmd_writer_op = cao_active ? cao_cmd_op : plo_active ? plo_cmd_op
      : move_active ? move_op : command_op;
  assign cmd_plo_op_ready = plo_active && writer_cmd_op_ready;
  assign cmd_plo_resp_valid = plo_active && writer_cmd_resp_valid;
  assign cmd_plo_resp = writer_cmd_resp;
  assign cmd_cao_op_ready = cao_active && writer_cmd_op_ready;
  assign cmd_cao_resp_valid = cao_active && writer_cmd_resp_valid;
  assign cmd_cao_resp = writer_cmd_resp;

  // ENGINE REQUEST
  // Fields the opcode does not name stay zero, so reserved bits never reach
  // the engine.
  always_comb begin
    cmd_plo_req          = '0;
    cmd_plo_req.opcode   = decoded.fields.opcode;
    cmd_plo_req.table_id = decoded.fields.table_id;
    cmd_plo_req.rule_id  = decoded.fields.rule_id;
    if (decoded.fields.opcode == OP_ACL_INSERT) begin
      cmd_plo_req.acl_class = CLASS_W'(decoded.fields.prefix_len);
      cmd_plo_req.ad = {decoded.fields.rule_id, decoded.fields.ad[AD_DATA_W-1:0]};
      cmd_plo_req.x = decoded.row_x;
      cmd_plo_req.y = decoded.row_y;
    end
    if (decoded.fields.opcode == OP_HIT_QUERY) begin
      cmd_plo_req.hit_clear = decoded.fields.flag;
    end
  end

  assign cmd_plo_req_valid = disp_state_q == DISP_ENGINE && !route_engine;

  // The route key and the encoded entry come straight from stage registers.
  // The next hop is zero extended under the counter id.
  always_comb begin
    cmd_cao_req            = '0;
    cmd_cao_req.opcode     = decoded.fields.opcode;
    cmd_cao_req.table_id   = decoded.fields.table_id;
    cmd_cao_req.prefix_len = decoded.fields.prefix_len;
    cmd_cao_req.route_key  = {decoded.fields.vrf, decoded.route_address};
    if (decoded.fields.opcode == OP_ROUTE_INSERT) begin
      cmd_cao_req.ad = {ad_cnt_id(decoded.fields.ad), (AD_DATA_W - NEXT_HOP_W)'(0),
                        decoded.fields.ad[NEXT_HOP_W-1:0]};
      cmd_cao_req.x  = decoded.row_x;
      cmd_cao_req.y  = decoded.row_y;
    end
    if (decoded.fields.opcode == OP_HIT_QUERY) begin
      cmd_cao_req.hit_clear = decoded.fields.flag;
    end
  end

  assign cmd_cao_req_valid = disp_state_q == DISP_ENGINE && route_engine;

  // BANK MOVE
  // The rank field is wider than a bank index in small builds. Saturating it
  // keeps min(rank, n) exact because n is below NUM_BANKS.
  bank_idx_t move_rank;
  logic      move_start;
  logic      move_op_ready;
  logic      move_resp_valid;
  logic      move_plo_renumber_valid;
  renumber_t move_plo_renumber;
  logic      move_cao_renumber_valid;
  renumber_t move_cao_renumber;

  assign move_start = disp_state_q == DISP_MOVE;
  assign move_op_ready = move_active && writer_cmd_op_ready;
  assign move_resp_valid = move_active && writer_cmd_resp_valid;
  assign move_rank = (int'(decoded.fields.rank) >= NUM_BANKS)
      ? BANK_W'(NUM_BANKS - 1) : bank_idx_t'(decoded.fields.rank);

  sol_cmd_move u_move (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_move_start           (move_start),
      .cmd_move_bank            (bank_index),
      .cmd_move_dest            (decoded.fields.dest),
      .cmd_move_rank            (move_rank),
      .cmd_move_managed         (table_managed_q),
      .cmd_move_table_used      (table_used),
      .bankmap_cmd_map          (bankmap_cmd_map),
      .plo_cmd_pool_first       (plo_cmd_pool_first),
      .plo_cmd_pool_end         (plo_cmd_pool_end),
      .cao_cmd_pool_first       (cao_cmd_pool_first),
      .cao_cmd_pool_end         (cao_cmd_pool_end),
      .move_writer_op_valid     (move_op_valid),
      .writer_move_op_ready     (move_op_ready),
      .move_writer_op           (move_op),
      .writer_move_resp_valid   (move_resp_valid),
      .writer_move_resp_status  (writer_cmd_resp.status),
      .writer_move_resp_err_slot(writer_cmd_resp.err_slot),
      .cmd_bankmap_move_valid   (cmd_bankmap_move_valid),
      .bankmap_cmd_move_ready   (bankmap_cmd_move_ready),
      .cmd_bankmap_move_bank    (cmd_bankmap_move_bank),
      .cmd_bankmap_move_dest    (cmd_bankmap_move_dest),
      .cmd_bankmap_move_rank    (cmd_bankmap_move_rank),
      .bankmap_cmd_move_done    (bankmap_cmd_move_done),
      .bankmap_cmd_move_stamp   (bankmap_cmd_move_stamp),
      .cmd_plo_renumber_valid   (move_plo_renumber_valid),
      .cmd_plo_renumber         (move_plo_renumber),
      .plo_cmd_renumber_busy    (plo_cmd_renumber_busy),
      .cmd_cao_renumber_valid   (move_cao_renumber_valid),
      .cmd_cao_renumber         (move_cao_renumber),
      .cao_cmd_renumber_busy    (cao_cmd_renumber_busy),
      .move_cmd_done            (move_done),
      .move_cmd_result          (move_result),
      .move_cmd_result_stamped  (move_result_stamped)
  );

  // ENGINE DROP
  // TABLE_MODE raw of a frozen table first makes its engine forget it,
  // through the renumber port with only the drop bit set. The pulse leaves
  // an idle engine, and busy follows from the next cycle on.
  logic      plo_drop_q;
  logic      cao_drop_q;
  renumber_t drop_renumber;

  assign drop_pulse = plo_drop_q || cao_drop_q;
  assign drop_busy  = route_engine ? cao_cmd_renumber_busy : plo_cmd_renumber_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plo_drop_q <= 1'b0;
      cao_drop_q <= 1'b0;
    end else begin
      plo_drop_q <= disp_state_q == DISP_DROP && !drop_busy && !route_engine;
      cao_drop_q <= disp_state_q == DISP_DROP && !drop_busy && route_engine && cao_cmd_idle;
    end
  end

  always_comb begin
    drop_renumber = '0;
    drop_renumber.drop[decoded.fields.table_id[0]] = 1'b1;
  end

  assign cmd_plo_renumber_valid = move_plo_renumber_valid || plo_drop_q;
  assign cmd_plo_renumber = plo_drop_q ? drop_renumber : move_plo_renumber;
  assign cmd_cao_renumber_valid = move_cao_renumber_valid || cao_drop_q;
  assign cmd_cao_renumber = cao_drop_q ? drop_renumber : move_cao_renumber;

  // COMPLETION QUEUE
  completion_t cpl_entry;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic [CPL_COUNT_W:0] cpl_count_next;

  always_comb begin
    cpl_entry            = '0;
    cpl_entry.opcode     = decoded.fields.opcode;
    cpl_entry.status     = cpl_q.status;
    cpl_entry.tag        = decoded.fields.tag;
    cpl_entry.commit_seq = cpl_q.seq;
    cpl_entry.moves      = cpl_q.moves;
    cpl_entry.hit        = cpl_q.hit;
    cpl_entry.detail     = cpl_q.detail;
  end

  assign cpl_push = disp_state_q == DISP_COMPLETE && cpl_in_ready;

  sol_fifo #(
      .DEPTH(CPL_DEPTH),
      .WIDTH(CPL_W)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_push),
      .in_ready (cpl_in_ready),
      .in_data  (cpl_entry),
      .out_valid(m_axis_cpl_tvalid),
      .out_ready(m_axis_cpl_tready),
      .out_data (m_axis_cpl_tdata),
      .count    (cpl_count)
  );

  assign cpl_count_next = {1'b0, cpl_count} + (CPL_COUNT_W + 1)'(cpl_push) -
                          (CPL_COUNT_W + 1)'(m_axis_cpl_tvalid && m_axis_cpl_tready);
  assign cpl_room_next = cpl_count_next < (CPL_COUNT_W + 1)'(CPL_DEPTH);

  // TABLE MODES
  // A mode changes with its completion, so the register view never shows a
  // command in progress.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_managed_q <= '0;
    end else if (cpl_push && cpl_q.status == ST_OK
        && decoded.fields.opcode == OP_TABLE_MODE) begin
      table_managed_q[decoded.fields.table_id] <= decoded.fields.managed;
    end
  end

  // FROZEN TABLES
  // A freeze is left by a reset, or for one table by TABLE_MODE raw once
  // its engine has forgotten it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_frozen_q <= '0;
    end else if (cpl_push && cpl_q.freeze) begin
      table_frozen_q[(decoded.fields.opcode == OP_BANK_MOVE)
          ? table_e'(decoded.fields.dest[1:0]) : decoded.fields.table_id] <= 1'b1;
    end else if (cpl_push && cpl_q.thaw) begin
      table_frozen_q[decoded.fields.table_id] <= 1'b0;
    end
  end

  // REGISTER UNIT EVENTS
  always_comb begin
    cmd_csr_update = '0;
    if (cpl_push && cpl_q.status == ST_OK && (decoded.op_route || decoded.fields.opcode inside
        {OP_ACL_INSERT, OP_ACL_DELETE, OP_SLOT_WRITE})) begin
      cmd_csr_update[decoded.fields.table_id] = 1'b1;
    end
  end

  assign cmd_csr_table_managed = table_managed_q;
  assign cmd_csr_table_frozen = table_frozen_q;

  assign cmd_csr_error = cpl_push && cpl_q.status != ST_OK;
  assign cmd_csr_busy = disp_state_q != DISP_IDLE;

endmodule
