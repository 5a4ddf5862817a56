// Command beats, their decode and the format checks of stages 1 and 2.
module sol_cmd_intake
  import sol_pkg::*;
  import sol_cmd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     s_axis_cmd_tvalid,
    output logic                     s_axis_cmd_tready,
    input  logic         [CMD_W-1:0] s_axis_cmd_tdata,
    input  logic                     s_axis_cmd_tlast,
    input  logic                     cmd_intake_open,         // next command may start
    output logic                     intake_cmd_last_accept,
    output logic                     intake_cmd_valid_q3,
    output cmd_decoded_t             intake_cmd_decoded_q3
);

  localparam int BEAT_IDX_W = $clog2(MAX_CMD_BEATS + 1);
  localparam int TERN_W = MAX_GROUP * ROW_W;
  localparam int V4_PREFIX_MAX = V4_ADDR_W;
  localparam int V6_PREFIX_MAX = V6_ADDR_W;
  localparam int CLASS_MAX = NUM_CLASSES - 1;
  localparam int V4_PAD_W = V6_ADDR_W - V4_ADDR_W;
  localparam int ROUTE_PAD_W = ROUTE_KEY_W - ROUTE_TRIE_W;  // key bits after the address

  // BEAT INTAKE
  // Beats are taken only while the unit is idle, through a registered ready,
  // so no path runs from TLAST to TREADY. Beats past the seventh are dropped
  // while their count saturates, so an over-long command drains to its TLAST
  // and fails on the count.
  logic [MAX_CMD_BEATS-1:0][CMD_W-1:0] beat_buf_q;
  logic [   BEAT_IDX_W-1:0]            beat_count_q;
  logic                                beat_accept;
  logic                                last_accept;
  logic                                cmd_ready_q;
  logic [     BEAT_IDX_W:0]            cmd_beats_q1;
  logic                                cmd_valid_q1;

  assign s_axis_cmd_tready = cmd_ready_q;
  assign beat_accept = s_axis_cmd_tvalid && s_axis_cmd_tready;
  assign last_accept = beat_accept && s_axis_cmd_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_q <= 1'b0;
    end else begin
      cmd_ready_q <= cmd_intake_open && !last_accept;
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
    fields.ad         = {beat0[107:96], beat0[87:64]};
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

  // DECODED COMMAND
  assign intake_cmd_last_accept = last_accept;
  assign intake_cmd_valid_q3 = cmd_valid_q3;

  always_comb begin
    intake_cmd_decoded_q3.fields          = fields_q2;
    intake_cmd_decoded_q3.width_log2      = width_log2_q2;
    intake_cmd_decoded_q3.op_route        = op_route_q2;
    intake_cmd_decoded_q3.op_slot         = op_slot_q2;
    intake_cmd_decoded_q3.query_outside   = query_outside_q2;
    intake_cmd_decoded_q3.prefix_len_over = prefix_len_over_q2;
    intake_cmd_decoded_q3.route_address   = route_address_q2;
    intake_cmd_decoded_q3.row_x           = row_x;
    intake_cmd_decoded_q3.row_y           = row_y;
    intake_cmd_decoded_q3.format_reason   = format_reason_q3;
    intake_cmd_decoded_q3.prefix_bits_set = prefix_bits_set_q3;
  end

endmodule
