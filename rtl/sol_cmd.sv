// Command intake, checks and in-order dispatch with completions.
module sol_cmd
  import sol_pkg::*;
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
    output logic           [           1:0]              cmd_plo_table_reset,     // A4, A6
    input  logic           [           1:0]              plo_cmd_table_used,      // A4, A6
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
    output logic           [           1:0]              cmd_cao_table_reset,     // R4, R6
    input  logic           [           1:0]              cao_cmd_table_used,      // R4, R6
    input  logic                                         cao_cmd_idle
);

  localparam int BEAT_IDX_W = $clog2(MAX_CMD_BEATS + 1);
  localparam int TERN_W = MAX_GROUP * ROW_W;
  localparam int REASON_W = 5;
  localparam int NUM_REASONS = 16;
  localparam int CPL_DEPTH = 2;
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int V4_PREFIX_MAX = V4_ADDR_W;
  localparam int V6_PREFIX_MAX = V6_ADDR_W;
  localparam int CLASS_MAX = NUM_CLASSES - 1;
  localparam int V4_PAD_W = V6_ADDR_W - V4_ADDR_W;
  localparam int ROUTE_PAD_W = ROUTE_KEY_W - ROUTE_TRIE_W;  // key bits after the address

  // MALFORMED reason codes
  localparam logic [REASON_W-1:0] RSN_NONE = '0;
  localparam int RSN_OPCODE = 1;
  localparam int RSN_BEATS = 2;
  localparam int RSN_TABLE_KIND = 3;
  localparam int RSN_PREFIX_LEN = 4;
  localparam int RSN_PREFIX_BITS = 5;
  localparam int RSN_DONT_CARE = 6;
  localparam int RSN_CLASS = 7;
  localparam int RSN_SLOT = 8;
  localparam int RSN_DEST = 9;
  localparam int RSN_MODE = 10;
  localparam int RSN_OWNER = 11;
  localparam int RSN_BANK_BUSY = 12;
  localparam int RSN_TABLE_BANKS = 13;
  localparam int RSN_TABLE_USED = 16;  // 15 is reserved

  // Beat 0 fields
  typedef struct packed {
    opcode_e              opcode;
    logic [TAG_W-1:0]     tag;
    table_e               table_id;
    logic [3:0]           bank;
    logic [7:0]           row;
    logic [RULE_ID_W-1:0] rule_id;
    logic [VRF_W-1:0]     vrf;
    logic                 flag;        // SLOT_WRITE valid, HIT_QUERY clear
    ad_t                  ad;
    logic [2:0]           dest;
    logic [3:0]           rank;
    logic                 managed;
    logic [7:0]           prefix_len;  // also the ACL class
  } cmd_fields_t;

  typedef enum logic [3:0] {
    DISP_IDLE,
    DISP_CHECK,
    DISP_OP,
    DISP_OP_WAIT,
    DISP_MOVE,
    DISP_MOVE_WAIT,
    DISP_ENGINE,
    DISP_ENGINE_WAIT,
    DISP_COMPLETE
  } disp_state_e;

  function automatic logic [REASON_W-1:0] lowest_reason(logic [NUM_REASONS:1] fail);
    lowest_reason = RSN_NONE;
    for (int reason = NUM_REASONS; reason >= 1; reason--) begin
      if (fail[reason]) begin
        lowest_reason = REASON_W'(reason);
      end
    end
  endfunction

  disp_state_e                                disp_state_q;
  disp_state_e                                disp_state_next;
  logic                                       cpl_in_ready;
  logic                                       cpl_push;

  // BEAT INTAKE
  // Beats are taken only while the unit is idle, through a registered ready,
  // so no path runs from TLAST to TREADY. Beats past the seventh are dropped
  // while their count saturates, so an over-long command drains to its TLAST
  // and fails on the count. The route engine finishes its trie bookkeeping
  // after its completion, so the next command also waits for its idle flag.
  logic        [MAX_CMD_BEATS-1:0][CMD_W-1:0] beat_buf_q;
  logic        [   BEAT_IDX_W-1:0]            beat_count_q;
  logic                                       beat_accept;
  logic                                       last_accept;
  logic                                       cmd_ready_q;
  logic                                       cpl_room_next;
  logic        [     BEAT_IDX_W:0]            cmd_beats_q1;
  logic                                       cmd_valid_q1;

  assign s_axis_cmd_tready = cmd_ready_q;
  assign beat_accept = s_axis_cmd_tvalid && s_axis_cmd_tready;
  assign last_accept = beat_accept && s_axis_cmd_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= writer_cmd_init_done && disp_state_next == DISP_IDLE && !last_accept &&
                     cpl_room_next && cao_cmd_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (last_accept) begin
      beat_count_q <= '0;
    end else if (beat_accept && beat_count_q != BEAT_IDX_W'(MAX_CMD_BEATS)) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && beat_count_q != BEAT_IDX_W'(MAX_CMD_BEATS)) begin
      beat_buf_q[beat_count_q] <= s_axis_cmd_tdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q1 <= 1'b0;
      cmd_beats_q1 <= '0;
    end else begin
      cmd_valid_q1 <= last_accept;
      if (last_accept) begin
        cmd_beats_q1 <= {1'b0, beat_count_q} + 1'b1;
      end
    end
  end

  // STAGE 1 DECODE AND BEAT MUX
  // Reserved bits of beat 0 are ignored.
  // verilator lint_off UNUSEDSIGNAL
  logic [CMD_W-1:0] beat0;
  // verilator lint_on UNUSEDSIGNAL
  cmd_fields_t fields;
  logic [1:0] width_log2;
  logic op_route;
  logic op_acl;
  logic op_slot;  // addresses a slot: SLOT_WRITE and HIT_QUERY
  logic prefix_len_over;
  logic known_opcode;
  logic bank_outside;
  logic slot_outside;
  logic [BEAT_IDX_W:0] expected_beats;
  logic [NUM_REASONS:1] format_fail;
  logic [TERN_W-1:0] mask_beats;
  logic [MAX_GROUP-1:0][ROW_W-1:0] value_segments;
  logic [MAX_GROUP-1:0][ROW_W-1:0] mask_segments;
  logic [MAX_GROUP-1:0][ROW_W-1:0] row_value;
  logic [MAX_GROUP-1:0][ROW_W-1:0] row_mask;
  logic [V6_ADDR_W-1:0] route_address;
  logic [V6_ADDR_W-1:0] route_prefix_mask;
  logic [ROUTE_KEY_W-1:0] route_value;
  logic [ROUTE_KEY_W-1:0] route_mask;

  assign beat0 = beat_buf_q[0];

  always_comb begin
    fields.opcode     = opcode_e'(beat0[7:0]);
    fields.tag        = beat0[31:16];
    fields.table_id   = table_e'(beat0[33:32]);
    fields.bank       = beat0[43:40];
    fields.row        = beat0[55:48];
    fields.rule_id    = beat0[59:48];
    fields.vrf        = beat0[59:48];
    fields.flag       = beat0[63];
    fields.ad         = beat0[87:64];
    fields.dest       = beat0[50:48];
    fields.rank       = beat0[59:56];
    fields.managed    = beat0[40];
    fields.prefix_len = beat0[47:40];
  end

  assign width_log2 = table_width_log2(fields.table_id);
  assign op_route = fields.opcode inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE};
  assign op_acl = fields.opcode inside {OP_ACL_INSERT, OP_ACL_DELETE};
  assign op_slot = fields.opcode inside {OP_SLOT_WRITE, OP_HIT_QUERY};

  // Entries of 2^w rows take w+1 value beats and as many mask beats.
  always_comb begin
    known_opcode   = 1'b1;
    expected_beats = '0;
    case (fields.opcode)
      OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_HIT_QUERY: expected_beats = 2;
      OP_ACL_DELETE, OP_BANK_MOVE, OP_TABLE_MODE: expected_beats = 1;
      OP_ACL_INSERT, OP_SLOT_WRITE: expected_beats = 3 + 2 * (BEAT_IDX_W + 1)'(width_log2);
      default: known_opcode = 1'b0;
    endcase
  end

  assign bank_outside = int'(fields.bank) >= NUM_BANKS;
  assign prefix_len_over = fields.table_id[0] ? int'(fields.prefix_len) > V6_PREFIX_MAX
      : int'(fields.prefix_len) > V4_PREFIX_MAX;
  assign slot_outside = bank_outside || int'(fields.row) >= BANK_ROWS
      || (fields.row & ((8'd1 << width_log2) - 8'd1)) != '0;

  always_comb begin
    format_fail = '0;
    format_fail[RSN_OPCODE] = !known_opcode;
    format_fail[RSN_BEATS] = cmd_beats_q1 != expected_beats;
    format_fail[RSN_TABLE_KIND] = (op_route && fields.table_id[1])
        || (op_acl && !fields.table_id[1]);
    format_fail[RSN_PREFIX_LEN] = op_route && prefix_len_over;
    format_fail[RSN_CLASS] = fields.opcode == OP_ACL_INSERT && int'(fields.prefix_len) > CLASS_MAX;
    format_fail[RSN_SLOT] = (fields.opcode == OP_SLOT_WRITE && slot_outside)
        || (fields.opcode == OP_BANK_MOVE && bank_outside);
    format_fail[RSN_DEST] = fields.opcode == OP_BANK_MOVE && fields.dest > BANK_DEST_NONE;
  end

  // Value beats always start at beat 1, mask beats right after them.
  always_comb begin
    case (width_log2)
      2'd0:    mask_beats = TERN_W'({beat_buf_q[4], beat_buf_q[3], beat_buf_q[2]});
      2'd1:    mask_beats = TERN_W'({beat_buf_q[5], beat_buf_q[4], beat_buf_q[3]});
      default: mask_beats = TERN_W'({beat_buf_q[6], beat_buf_q[5], beat_buf_q[4]});
    endcase
  end

  // Segment s of the ternary data is bits [80s+79:80s], and group row 0
  // takes the most significant segment of the entry. Rows past the entry
  // stay zero, so later stages need not know the width.
  assign value_segments = TERN_W'({beat_buf_q[3], beat_buf_q[2], beat_buf_q[1]});
  assign mask_segments  = mask_beats;

  always_comb begin
    row_value = '0;
    row_mask  = '0;
    case (width_log2)
      2'd0: begin
        row_value[0] = value_segments[0];
        row_mask[0]  = mask_segments[0];
      end
      2'd1: begin
        row_value[0] = value_segments[1];
        row_value[1] = value_segments[0];
        row_mask[0]  = mask_segments[1];
        row_mask[1]  = mask_segments[0];
      end
      default: begin
        for (int row = 0; row < MAX_GROUP; row++) begin
          row_value[row] = value_segments[MAX_GROUP-1-row];
          row_mask[row]  = mask_segments[MAX_GROUP-1-row];
        end
      end
    endcase
    if (fields.opcode == OP_ROUTE_INSERT) begin
      row_value    = '0;
      row_mask     = '0;
      row_value[0] = route_value[ROUTE_KEY_W-1:ROW_W];
      row_mask[0]  = route_mask[ROUTE_KEY_W-1:ROW_W];
      if (fields.table_id[0]) begin
        row_value[1] = route_value[ROW_W-1:0];
        row_mask[1]  = route_mask[ROW_W-1:0];
      end
    end
  end

  // ROUTE ENTRY
  // A route entry is laid out as the route key: the VRF, the address left
  // aligned, then zeros. The mask covers the VRF and the first L address
  // bits. An R4 address is left aligned here already, so the trie key and
  // the prefix check see both tables alike.
  assign route_address = fields.table_id[0] ? beat_buf_q[1]
      : {beat_buf_q[1][V4_ADDR_W-1:0], V4_PAD_W'(0)};
  assign route_prefix_mask = ~({V6_ADDR_W{1'b1}} >> fields.prefix_len);
  assign route_value = {fields.vrf, route_address, ROUTE_PAD_W'(0)};
  assign route_mask = {{VRF_W{1'b1}}, route_prefix_mask, ROUTE_PAD_W'(0)};

  cmd_fields_t fields_q2;
  logic [1:0] width_log2_q2;
  logic [NUM_REASONS:1] format_fail_q2;
  logic op_route_q2;
  logic op_slot_q2;
  logic query_outside_q2;
  logic check_dont_care_q2;
  logic prefix_len_over_q2;
  logic [V6_ADDR_W-1:0] route_address_q2;
  logic [MAX_GROUP-1:0][ROW_W-1:0] row_value_q2;
  logic [MAX_GROUP-1:0][ROW_W-1:0] row_mask_q2;
  logic cmd_valid_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q2 <= 1'b0;
    end else begin
      cmd_valid_q2 <= cmd_valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_q2          <= '0;
      width_log2_q2      <= '0;
      format_fail_q2     <= '0;
      op_route_q2        <= 1'b0;
      op_slot_q2         <= 1'b0;
      query_outside_q2   <= 1'b0;
      check_dont_care_q2 <= 1'b0;
      prefix_len_over_q2 <= 1'b0;
    end else if (cmd_valid_q1) begin
      fields_q2 <= fields;
      width_log2_q2 <= width_log2;
      format_fail_q2 <= format_fail;
      op_route_q2 <= op_route;
      op_slot_q2 <= op_slot;
      query_outside_q2 <= fields.opcode == OP_HIT_QUERY && slot_outside;
      check_dont_care_q2 <= fields.opcode == OP_ACL_INSERT
          || (fields.opcode == OP_SLOT_WRITE && fields.flag);
      prefix_len_over_q2 <= prefix_len_over;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid_q1) begin
      route_address_q2 <= route_address;
      row_value_q2     <= row_value;
      row_mask_q2      <= row_mask;
    end
  end

  // STAGE 2 WIDE CHECKS AND ROW ENCODING
  // The row registers hold until the command completes, so the encoded rows
  // drive the slot operation without a register of their own.
  logic [MAX_GROUP-1:0] row_dont_care_set;
  logic [V6_ADDR_W-1:0] address_low_bits;
  logic prefix_bits_set;
  logic prefix_bits_fail;
  logic dont_care_fail;
  logic [MAX_GROUP-1:0][ROW_W-1:0] row_x;
  logic [MAX_GROUP-1:0][ROW_W-1:0] row_y;

  always_comb begin
    for (int row = 0; row < MAX_GROUP; row++) begin
      row_dont_care_set[row] = |(row_value_q2[row] & ~row_mask_q2[row]);
    end
  end

  assign dont_care_fail = check_dont_care_q2 && |row_dont_care_set;

  // Address bits past the prefix of the left-aligned address
  assign address_low_bits = {V6_ADDR_W{1'b1}} >> fields_q2.prefix_len;
  assign prefix_bits_set = |(route_address_q2 & address_low_bits);
  assign prefix_bits_fail = op_route_q2 && prefix_bits_set;

  assign row_x = row_value_q2 & row_mask_q2;
  assign row_y = ~row_value_q2 & row_mask_q2;

  logic [REASON_W-1:0] format_reason_q3;
  logic prefix_bits_set_q3;
  logic cmd_valid_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q3       <= 1'b0;
      format_reason_q3   <= RSN_NONE;
      prefix_bits_set_q3 <= 1'b0;
    end else begin
      cmd_valid_q3 <= cmd_valid_q2;
      if (cmd_valid_q2) begin
        prefix_bits_set_q3 <= prefix_bits_set;
        format_reason_q3 <= lowest_reason(
            format_fail_q2
            | (NUM_REASONS'(prefix_bits_fail) << (RSN_PREFIX_BITS - 1))
            | (NUM_REASONS'(dont_care_fail) << (RSN_DONT_CARE - 1))
        );
      end
    end
  end

  // STAGE 3 STATE CHECKS
  // Every earlier command has completed, so the map, the valid counts, the
  // modes and the engines' table state already hold what it left.
  logic      [NUM_TABLES-1:0] table_managed_q;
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
  logic      [NUM_TABLES-1:0] move_managed;
  logic      [ NUM_REASONS:1] state_fail;
  logic      [  REASON_W-1:0] reason;

  assign bank_index = bank_idx_t'(fields_q2.bank);
  assign bank_owned = bankmap_cmd_map[bank_index].assigned
      && bankmap_cmd_map[bank_index].table_id == fields_q2.table_id;
  assign table_managed = table_managed_q[fields_q2.table_id];
  assign route_engine = !fields_q2.table_id[1];
  assign engine_query = fields_q2.opcode == OP_HIT_QUERY && table_managed;
  assign route_query = engine_query && route_engine;
  assign to_engine = table_managed && fields_q2.opcode inside
      {OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ACL_INSERT, OP_ACL_DELETE, OP_HIT_QUERY};
  assign table_used = {plo_cmd_table_used, cao_cmd_table_used};

  always_comb begin
    table_owns_banks = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bankmap_cmd_map[bank].assigned && bankmap_cmd_map[bank].table_id == fields_q2.table_id)
      begin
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
    if (fields_q2.dest < BANK_DEST_NONE) begin
      move_joined[fields_q2.dest[1:0]] = 1'b1;
    end
  end

  assign move_managed = (move_left | move_joined) & table_managed_q;

  // Reason 8 of HIT_QUERY belongs to its raw form, because the managed forms
  // reuse the bank and row bits. Reasons 4 and 5 belong to the route form.
  always_comb begin
    state_fail = '0;
    state_fail[RSN_PREFIX_LEN] = route_query && prefix_len_over_q2;
    state_fail[RSN_PREFIX_BITS] = route_query && prefix_bits_set_q3;
    state_fail[RSN_SLOT] = query_outside_q2 && !table_managed;
    state_fail[RSN_MODE] = (fields_q2.opcode == OP_SLOT_WRITE && table_managed)
        || ((op_route_q2 || fields_q2.opcode inside {OP_ACL_INSERT, OP_ACL_DELETE})
        && !table_managed);
    state_fail[RSN_OWNER] = op_slot_q2 && !engine_query && !bank_owned;
    state_fail[RSN_BANK_BUSY] = fields_q2.opcode == OP_BANK_MOVE
        && writer_cmd_valid_count[bank_index] != '0;
    state_fail[RSN_TABLE_BANKS] = fields_q2.opcode == OP_TABLE_MODE && table_owns_banks;
    state_fail[RSN_TABLE_USED] = fields_q2.opcode == OP_BANK_MOVE
        && (move_managed & table_used) != '0;
  end

  assign reason = (format_reason_q3 != RSN_NONE) ? format_reason_q3 : lowest_reason(state_fail);

  // DISPATCH
  status_e                         cpl_status_q;
  logic           [          31:0] cpl_detail_q;
  seq_t                            cpl_seq_q;
  logic           [MOVE_CNT_W-1:0] cpl_moves_q;
  logic                            cpl_hit_q;
  logic                            engine_req_ready;
  logic                            engine_done;
  engine_result_t                  engine_result;
  logic                            engine_result_stamped;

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
        if (cmd_valid_q3) begin
          if (reason != RSN_NONE) begin
            disp_state_next = DISP_COMPLETE;
          end else if (to_engine) begin
            disp_state_next = DISP_ENGINE;
          end else if (op_slot_q2) begin
            disp_state_next = DISP_OP;
          end else if (fields_q2.opcode == OP_BANK_MOVE) begin
            disp_state_next = DISP_MOVE;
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
      DISP_MOVE: begin
        if (bankmap_cmd_move_ready) begin
          disp_state_next = DISP_MOVE_WAIT;
        end
      end
      DISP_MOVE_WAIT: begin
        if (bankmap_cmd_move_done) begin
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
      DISP_COMPLETE: begin
        if (cpl_in_ready) begin
          disp_state_next = DISP_IDLE;
        end
      end
      default: disp_state_next = DISP_IDLE;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_status_q <= ST_OK;
      cpl_detail_q <= '0;
      cpl_seq_q    <= '0;
      cpl_moves_q  <= '0;
      cpl_hit_q    <= 1'b0;
    end else if (disp_state_q == DISP_CHECK && cmd_valid_q3) begin
      cpl_status_q <= (reason != RSN_NONE) ? ST_MALFORMED : ST_OK;
      cpl_detail_q <= 32'(reason);
      cpl_seq_q    <= writer_cmd_search_seq;
      cpl_moves_q  <= '0;
      cpl_hit_q    <= 1'b0;
    end else if (disp_state_q == DISP_OP_WAIT && writer_cmd_resp_valid) begin
      cpl_seq_q <= writer_cmd_resp.stamp;
      if (writer_cmd_resp.status == SOP_SHADOW_ERR) begin
        cpl_status_q <= ST_SHADOW_ERROR;
        cpl_detail_q <= {
          16'd0, 8'(writer_cmd_resp.err_slot.bank), 8'(writer_cmd_resp.err_slot.row)
        };
      end else begin
        cpl_hit_q <= fields_q2.opcode == OP_HIT_QUERY && writer_cmd_resp.hit;
      end
    end else if (disp_state_q == DISP_MOVE_WAIT && bankmap_cmd_move_done) begin
      cpl_seq_q <= bankmap_cmd_move_stamp;
    end else if (disp_state_q == DISP_ENGINE_WAIT && engine_done) begin
      cpl_status_q <= engine_result.status;
      cpl_detail_q <= engine_result.detail;
      cpl_seq_q <= engine_result_stamped ? engine_result.commit_seq : writer_cmd_search_seq;
      cpl_moves_q <= engine_result.moves;
      cpl_hit_q <= fields_q2.opcode == OP_HIT_QUERY && engine_result.status == ST_OK
          && engine_result.hit;
    end
  end

  // SLOT OPERATION
  slot_t    op_slot_addr;
  slot_op_t command_op;
  logic     engine_active;
  logic     plo_active;
  logic     cao_active;

  assign op_slot_addr.bank = bank_index;
  assign op_slot_addr.row  = row_idx_t'(fields_q2.row);

  always_comb begin
    command_op = '0;
    command_op.dst = op_slot_addr;
    command_op.width_log2 = width_log2_q2;
    if (fields_q2.opcode == OP_HIT_QUERY) begin
      command_op.op = SOP_HIT_QUERY;
      command_op.hit_clear = fields_q2.flag;
    end else if (fields_q2.flag) begin
      command_op.op = SOP_WRITE;
      command_op.valid = MAX_GROUP'((1 << (1 << width_log2_q2)) - 1);
      command_op.x = row_x;
      command_op.y = row_y;
      command_op.ad = fields_q2.ad;
    end else begin
      command_op.op = SOP_INVALIDATE;
    end
  end

  // The engine of the command owns the writer port from its acceptance to
  // its result, so the writer only ever sees one issuer.
  assign engine_active = disp_state_q == DISP_ENGINE_WAIT;
  assign plo_active = engine_active && !route_engine;
  assign cao_active = engine_active && route_engine;
  assign cmd_writer_op_valid = disp_state_q == DISP_OP || (plo_active && plo_cmd_op_valid)
      || (cao_active && cao_cmd_op_valid);
  assign cmd_writer_op = cao_active ? cao_cmd_op : plo_active ? plo_cmd_op : command_op;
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
    cmd_plo_req.opcode   = fields_q2.opcode;
    cmd_plo_req.table_id = fields_q2.table_id;
    cmd_plo_req.rule_id  = fields_q2.rule_id;
    if (fields_q2.opcode == OP_ACL_INSERT) begin
      cmd_plo_req.acl_class = CLASS_W'(fields_q2.prefix_len);
      cmd_plo_req.ad = fields_q2.ad;
      cmd_plo_req.x = row_x;
      cmd_plo_req.y = row_y;
    end
    if (fields_q2.opcode == OP_HIT_QUERY) begin
      cmd_plo_req.hit_clear = fields_q2.flag;
    end
  end

  assign cmd_plo_req_valid = disp_state_q == DISP_ENGINE && !route_engine;

  // The route key and the encoded entry come straight from stage registers.
  // The next hop is zero extended.
  always_comb begin
    cmd_cao_req            = '0;
    cmd_cao_req.opcode     = fields_q2.opcode;
    cmd_cao_req.table_id   = fields_q2.table_id;
    cmd_cao_req.prefix_len = fields_q2.prefix_len;
    cmd_cao_req.route_key  = {fields_q2.vrf, route_address_q2};
    if (fields_q2.opcode == OP_ROUTE_INSERT) begin
      cmd_cao_req.ad = AD_W'(fields_q2.ad[NEXT_HOP_W-1:0]);
      cmd_cao_req.x  = row_x;
      cmd_cao_req.y  = row_y;
    end
    if (fields_q2.opcode == OP_HIT_QUERY) begin
      cmd_cao_req.hit_clear = fields_q2.flag;
    end
  end

  assign cmd_cao_req_valid = disp_state_q == DISP_ENGINE && route_engine;

  // BANK MOVE
  // The rank field is wider than a bank index in small builds. Saturating it
  // keeps min(rank, n) exact because n is below NUM_BANKS.
  logic [NUM_TABLES-1:0] move_reset_q;

  assign cmd_bankmap_move_valid = disp_state_q == DISP_MOVE;
  assign cmd_bankmap_move_bank = bank_index;
  assign cmd_bankmap_move_dest = fields_q2.dest;
  assign cmd_bankmap_move_rank = (int'(fields_q2.rank) >= NUM_BANKS)
      ? BANK_W'(NUM_BANKS - 1) : bank_idx_t'(fields_q2.rank);

  // The tables are taken from the map before the move switches it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_reset_q <= '0;
    end else if (disp_state_q == DISP_CHECK && cmd_valid_q3) begin
      move_reset_q <= move_managed;
    end
  end

  // The engines reset a table in the cycle after the map has switched.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_plo_table_reset <= '0;
      cmd_cao_table_reset <= '0;
    end else if (disp_state_q == DISP_MOVE_WAIT && bankmap_cmd_move_done) begin
      cmd_plo_table_reset <= move_reset_q[TBL_A6:TBL_A4];
      cmd_cao_table_reset <= move_reset_q[TBL_R6:TBL_R4];
    end else begin
      cmd_plo_table_reset <= '0;
      cmd_cao_table_reset <= '0;
    end
  end

  // COMPLETION QUEUE
  completion_t cpl_entry;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic [CPL_COUNT_W:0] cpl_count_next;

  always_comb begin
    cpl_entry            = '0;
    cpl_entry.opcode     = fields_q2.opcode;
    cpl_entry.status     = cpl_status_q;
    cpl_entry.tag        = fields_q2.tag;
    cpl_entry.commit_seq = cpl_seq_q;
    cpl_entry.moves      = cpl_moves_q;
    cpl_entry.hit        = cpl_hit_q;
    cpl_entry.detail     = cpl_detail_q;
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
    end else if (cpl_push && cpl_status_q == ST_OK && fields_q2.opcode == OP_TABLE_MODE) begin
      table_managed_q[fields_q2.table_id] <= fields_q2.managed;
    end
  end

  // REGISTER UNIT EVENTS
  always_comb begin
    cmd_csr_update = '0;
    if (cpl_push && cpl_status_q == ST_OK && (op_route_q2 || fields_q2.opcode inside
        {OP_ACL_INSERT, OP_ACL_DELETE, OP_SLOT_WRITE})) begin
      cmd_csr_update[fields_q2.table_id] = 1'b1;
    end
  end

  assign cmd_csr_table_managed = table_managed_q;

  assign cmd_csr_error = cpl_push && cpl_status_q != ST_OK;
  assign cmd_csr_busy = disp_state_q != DISP_IDLE;

endmodule
