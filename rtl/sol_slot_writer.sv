// Single writer of the banks, shadow store, associated data and hit bits.
module sol_slot_writer
  import sol_pkg::*;
(
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples rst_n in its disable iff clauses.
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                     cmd_writer_op_valid,
    output logic                                     writer_cmd_op_ready,
    input  slot_op_t                                 cmd_writer_op,
    output logic                                     writer_cmd_resp_valid,
    output slot_resp_t                               writer_cmd_resp,
    input  logic                                     adram_writer_refresh_valid,
    output logic                                     writer_adram_refresh_ready,
    input  slot_t                                    adram_writer_refresh_slot,
    input  logic                                     scrub_writer_refresh_valid,
    output logic                                     writer_scrub_refresh_ready,
    input  slot_t                                    scrub_writer_refresh_slot,
    input  logic                                     scrub_writer_fix_valid,
    output logic                                     writer_scrub_fix_ready,
    input  slot_t                                    scrub_writer_fix_slot,
    input  bank_map_t                                bankmap_writer_map,
    input  logic                                     keybld_writer_search_valid_q5,
    output seq_t                                     writer_cmd_search_seq,
    output bank_write_t                              writer_bank_write,
    output ad_write_t                                writer_adram_write,
    output hit_op_t                                  writer_csr_hit_op,
    input  logic                                     csr_writer_hit_bit,
    output logic        [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,
    output logic                                     writer_init_done,
    input  logic        [          1:0]              csr_writer_inject_ad,
    input  logic        [          1:0]              csr_writer_inject_shadow,
    input  logic                                     csr_writer_inject_parity,
    output logic        [          2:0]              writer_csr_inject_used,
    output logic                                     writer_csr_shadow_err,
    output slot_t                                    writer_csr_shadow_err_slot,
    output logic                                     writer_csr_shadow_fixed
);

  localparam int NUM_QUADS = NUM_ROWS / MAX_GROUP;
  localparam int QUAD_W = (NUM_QUADS > 1) ? $clog2(NUM_QUADS) : 1;
  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int QUAD_ROW_W = ROW_IDX_W - LANE_W;  // quads in one bank
  localparam logic [QUAD_W-1:0] LAST_QUAD = QUAD_W'(NUM_QUADS - 1);
  localparam int COUNT_W = ROW_IDX_W + 1;

  // Repair ports
  localparam int NUM_REPAIR = 3;
  localparam int REPAIR_ADRAM = 0;
  localparam int REPAIR_SCRUB_REFRESH = 1;
  localparam int REPAIR_SCRUB_FIX = 2;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_READ,
    PHASE_DATA,
    PHASE_DECODE,
    PHASE_COMMIT,
    PHASE_QUERY
  } phase_e;

  function automatic logic [MAX_GROUP-1:0] group_mask(logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return 4'b0001;
      2'd1:    return 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic slot_t group_base(slot_t slot, logic [1:0] width_log2);
    slot_t base;
    base = slot;
    if (width_log2 != 2'd0) base.row[0] = 1'b0;
    if (width_log2[1]) base.row[1] = 1'b0;
    return base;
  endfunction

  function automatic logic [QUAD_W-1:0] quad_of(slot_t slot);
    return QUAD_W'({slot.bank, slot.row[ROW_IDX_W-1:LANE_W]});
  endfunction

  function automatic logic [2:0] ones(logic [MAX_GROUP-1:0] bits);
    logic [2:0] total;
    total = '0;
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      total = total + 3'(bits[lane]);
    end
    return total;
  endfunction

  // INITIALIZATION
  // One aligned quad of every bank row and shadow word per cycle.
  logic init_active_q;
  logic [QUAD_W-1:0] init_quad_q;
  slot_t init_slot;

  if (QUAD_W > QUAD_ROW_W) begin : g_init_bank
    assign init_slot.bank = bank_idx_t'(init_quad_q[QUAD_W-1:QUAD_ROW_W]);
  end else begin : g_init_one_bank
    assign init_slot.bank = '0;
  end
  assign init_slot.row = {init_quad_q[QUAD_ROW_W-1:0], LANE_W'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_quad_q <= '0;
      writer_init_done <= 1'b0;
    end else if (init_active_q) begin
      init_quad_q <= init_quad_q + 1'b1;
      if (init_quad_q == LAST_QUAD) begin
        init_active_q <= 1'b0;
        writer_init_done <= 1'b1;
      end
    end
  end

  // ARBITER
  // Each repair port is served at most once between two engine
  // operations, so a refresh never waits behind more than one of them.
  phase_e phase_q;
  slot_op_t op_q;
  logic op_from_engine_q;
  logic query_done;
  logic capture_ok;
  logic engine_grant;
  logic op_capture;
  logic [NUM_REPAIR-1:0] repair_valid;
  logic [NUM_REPAIR-1:0] repair_open;
  logic [NUM_REPAIR-1:0] repair_grant;
  logic [NUM_REPAIR-1:0] repair_served_q;
  slot_t refresh_slot;
  logic [1:0] refresh_width_log2;
  slot_op_t repair_op;
  slot_op_t engine_op;

  assign repair_valid = {
    scrub_writer_fix_valid, scrub_writer_refresh_valid, adram_writer_refresh_valid
  };
  assign repair_open = repair_valid & ~repair_served_q;
  assign capture_ok = writer_init_done && (phase_q == PHASE_IDLE ||
      (phase_q == PHASE_COMMIT && op_q.op != SOP_HIT_QUERY) || query_done);

  always_comb begin
    repair_grant = '0;
    engine_grant = 1'b0;
    if (capture_ok) begin
      if (repair_open[REPAIR_ADRAM]) repair_grant[REPAIR_ADRAM] = 1'b1;
      else if (repair_open[REPAIR_SCRUB_REFRESH]) repair_grant[REPAIR_SCRUB_REFRESH] = 1'b1;
      else if (repair_open[REPAIR_SCRUB_FIX]) repair_grant[REPAIR_SCRUB_FIX] = 1'b1;
      else if (cmd_writer_op_valid) engine_grant = 1'b1;
      else if (repair_valid[REPAIR_ADRAM]) repair_grant[REPAIR_ADRAM] = 1'b1;
      else if (repair_valid[REPAIR_SCRUB_REFRESH]) repair_grant[REPAIR_SCRUB_REFRESH] = 1'b1;
      else if (repair_valid[REPAIR_SCRUB_FIX]) repair_grant[REPAIR_SCRUB_FIX] = 1'b1;
    end
  end

  assign op_capture = engine_grant || (repair_grant != '0);
  assign writer_cmd_op_ready = engine_grant;
  assign writer_adram_refresh_ready = repair_grant[REPAIR_ADRAM];
  assign writer_scrub_refresh_ready = repair_grant[REPAIR_SCRUB_REFRESH];
  assign writer_scrub_fix_ready = repair_grant[REPAIR_SCRUB_FIX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_served_q <= '0;
    end else if (engine_grant) begin
      repair_served_q <= '0;
    end else begin
      repair_served_q <= repair_served_q | repair_grant;
    end
  end

  // OPERATION CAPTURE
  // A refresh covers the whole aligned group of its row, at the width of
  // the bank's table.
  assign refresh_slot = repair_grant[REPAIR_ADRAM] ? adram_writer_refresh_slot :
                                                   scrub_writer_refresh_slot;
  assign refresh_width_log2 = table_width_log2(bankmap_writer_map[refresh_slot.bank].table_id);

  always_comb begin
    repair_op = '0;
    if (repair_grant[REPAIR_SCRUB_FIX]) begin
      repair_op.op  = SOP_SHADOW_FIX;
      repair_op.dst = scrub_writer_fix_slot;
      repair_op.src = scrub_writer_fix_slot;
    end else begin
      repair_op.op = SOP_REFRESH;
      repair_op.dst = group_base(refresh_slot, refresh_width_log2);
      repair_op.src = group_base(refresh_slot, refresh_width_log2);
      repair_op.width_log2 = refresh_width_log2;
    end
  end

  // A CHECK writes any correction back to its own source.
  always_comb begin
    engine_op = cmd_writer_op;
    engine_op.dst = group_base(cmd_writer_op.dst, cmd_writer_op.width_log2);
    engine_op.src = group_base(cmd_writer_op.src, cmd_writer_op.width_log2);
    if (cmd_writer_op.op == SOP_CHECK) engine_op.dst = engine_op.src;
  end

  always_ff @(posedge clk) begin
    if (op_capture) begin
      op_q <= engine_grant ? engine_op : repair_op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_from_engine_q <= 1'b0;
    end else if (op_capture) begin
      op_from_engine_q <= engine_grant;
    end
  end

  // PHASES
  logic op_is_write;
  logic op_is_move;
  logic op_is_invalidate;
  logic op_is_ad_write;
  logic op_is_refresh;
  logic op_is_check;
  logic op_is_query;
  logic op_is_fix;
  logic op_reads_shadow;
  logic op_writes_bank;

  assign op_is_write = op_q.op == SOP_WRITE;
  assign op_is_move = op_q.op == SOP_MOVE;
  assign op_is_invalidate = op_q.op == SOP_INVALIDATE;
  assign op_is_ad_write = op_q.op == SOP_AD_WRITE;
  assign op_is_refresh = op_q.op == SOP_REFRESH;
  assign op_is_check = op_q.op == SOP_CHECK;
  assign op_is_query = op_q.op == SOP_HIT_QUERY;
  assign op_is_fix = op_q.op == SOP_SHADOW_FIX;
  assign op_reads_shadow = op_is_move || op_is_refresh || op_is_check || op_is_ad_write || op_is_fix;
  assign op_writes_bank = op_is_write || op_is_move || op_is_invalidate || op_is_refresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else if (op_capture) begin
      phase_q <= PHASE_READ;
    end else begin
      case (phase_q)
        PHASE_READ:   phase_q <= PHASE_DATA;
        PHASE_DATA:   phase_q <= op_reads_shadow ? PHASE_DECODE : PHASE_COMMIT;
        PHASE_DECODE: phase_q <= PHASE_COMMIT;
        PHASE_COMMIT: phase_q <= op_is_query ? PHASE_QUERY : PHASE_IDLE;
        PHASE_QUERY:  phase_q <= query_done ? PHASE_IDLE : PHASE_QUERY;
        default:      phase_q <= PHASE_IDLE;
      endcase
    end
  end

  // SHADOW READ
  slot_t read_slot;
  slot_t error_slot;
  logic shadow_read_en;
  shadow_row_t [MAX_GROUP-1:0] shadow_rows;
  logic [MAX_GROUP-1:0] shadow_single;
  logic [MAX_GROUP-1:0] shadow_double;
  logic read_failed;
  logic [LANE_W-1:0] first_failed_row;

  assign read_slot = op_is_ad_write ? op_q.dst : op_q.src;
  assign shadow_read_en = phase_q == PHASE_READ && op_reads_shadow;
  assign read_failed = shadow_double != '0;

  always_comb begin
    first_failed_row = '0;
    for (int row = MAX_GROUP - 1; row >= 0; row--) begin
      if (shadow_double[row]) first_failed_row = LANE_W'(row);
    end
    error_slot = read_slot;
    error_slot.row[LANE_W-1:0] = read_slot.row[LANE_W-1:0] | first_failed_row;
  end

  // VALID MIRROR
  // The valid bits of every quad are kept beside the shadow store, so the
  // valid counts need no second shadow read of the destination.
  logic mirror_read_en;
  logic mirror_write_en;
  logic mirror_data_en_q;
  logic [MAX_GROUP-1:0] mirror_rdata;
  logic [MAX_GROUP-1:0] mirror_valid_q;
  logic [MAX_GROUP-1:0] mirror_wdata;
  logic [MAX_GROUP-1:0] merged_valid;
  logic [MAX_GROUP-1:0] dst_lanes;

  assign mirror_read_en = phase_q == PHASE_READ && op_writes_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_data_en_q <= 1'b0;
    end else begin
      mirror_data_en_q <= mirror_read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (mirror_data_en_q) begin
      mirror_valid_q <= mirror_rdata;
    end
  end

  // COMMIT
  logic commit;
  logic do_bank;
  logic do_shadow;
  logic do_ad;
  logic do_hit;
  logic do_error;
  logic do_write_back;
  logic do_fixed;
  slot_t dst_base;
  logic [MAX_GROUP-1:0] op_group;
  shadow_row_t [MAX_GROUP-1:0] write_rows;
  bank_write_t bank_next;
  bank_write_t bank_init;
  ad_write_t ad_next;
  hit_op_t hit_next;

  assign commit = phase_q == PHASE_COMMIT;
  assign dst_base = op_q.dst;
  assign op_group = group_mask(op_q.width_log2);

  assign do_bank = commit && (op_is_write || op_is_invalidate ||
      ((op_is_move || op_is_refresh) && !read_failed));
  // A CHECK that corrects its source writes it back in its own commit.
  // Otherwise a second upset before the move would make the word
  // uncorrectable after the command has passed its checks.
  assign do_write_back = commit && !read_failed &&
      ((op_is_fix && shadow_single[0]) || (op_is_check && shadow_single != '0));
  assign do_shadow = do_write_back || (commit && (op_is_write || op_is_invalidate ||
      ((op_is_move || op_is_refresh || op_is_ad_write) && !read_failed)));
  assign do_ad = commit && (op_is_write ||
      ((op_is_move || op_is_refresh || op_is_ad_write) && !read_failed));
  assign do_hit = commit && (op_is_write || op_is_invalidate || op_is_query ||
      (op_is_move && !read_failed));
  assign do_error = commit && op_reads_shadow && read_failed;
  assign do_fixed = do_write_back || (commit && !read_failed && op_is_refresh &&
      shadow_single != '0);

  always_comb begin
    for (int row = 0; row < MAX_GROUP; row++) begin
      if (op_is_write) begin
        write_rows[row].owner = op_q.owner;
        write_rows[row].ad = op_q.ad;
        write_rows[row].valid = op_q.valid[row];
        write_rows[row].x = op_q.x[row];
        write_rows[row].y = op_q.y[row];
      end else if (op_is_invalidate) begin
        write_rows[row] = '0;
      end else begin
        write_rows[row] = shadow_rows[row];
        if (op_is_ad_write) write_rows[row].ad = op_q.ad;
      end
    end
  end

  always_comb begin
    bank_next = '0;
    bank_next.en = 1'b1;
    bank_next.slot = dst_base;
    bank_next.width_log2 = op_q.width_log2;
    for (int row = 0; row < MAX_GROUP; row++) begin
      if (op_group[row]) begin
        bank_next.valid[row] = write_rows[row].valid;
        bank_next.x[row] = write_rows[row].x;
        bank_next.y[row] = write_rows[row].y;
      end
    end
    bank_next.parity_invert = csr_writer_inject_parity;
  end

  always_comb begin
    bank_init = '0;
    bank_init.en = 1'b1;
    bank_init.slot = init_slot;
    bank_init.width_log2 = 2'd2;
  end

  always_comb begin
    ad_next.en = do_ad;
    ad_next.slot = dst_base;
    ad_next.data = (op_is_write || op_is_ad_write) ? op_q.ad : shadow_rows[0].ad;
    ad_next.inject_flips = csr_writer_inject_ad;
  end

  always_comb begin
    hit_next = '0;
    if (do_hit) begin
      if (op_is_query) begin
        hit_next.op = HIT_QUERY;
        hit_next.clear = op_q.hit_clear;
        hit_next.dst = op_q.dst;
      end else if (op_q.retire_moved) begin
        hit_next.op  = HIT_MERGE;
        hit_next.dst = op_q.moved_to;
        hit_next.src = op_q.dst;
      end else begin
        hit_next.op  = HIT_CLEAR;
        hit_next.dst = op_q.dst;
      end
    end
  end

  // Injection is left pending through the initialization sweep.
  assign writer_csr_inject_used[0] = do_ad && csr_writer_inject_ad != '0;
  assign writer_csr_inject_used[1] = do_shadow && csr_writer_inject_shadow != '0;
  assign writer_csr_inject_used[2] = do_bank && csr_writer_inject_parity;

  // Quad valid bits after the write, in lane order
  assign dst_lanes = op_group << dst_base.row[LANE_W-1:0];

  always_comb begin
    merged_valid = mirror_valid_q;
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      if (dst_lanes[lane]) begin
        merged_valid[lane] = write_rows[LANE_W'(lane)-dst_base.row[LANE_W-1:0]].valid;
      end
    end
  end

  // SHADOW STORE
  sol_shadow u_shadow (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .writer_shadow_read_en         (shadow_read_en),
      .writer_shadow_read_slot       (read_slot),
      .writer_shadow_read_width_log2 (op_q.width_log2),
      .writer_shadow_write_en        (init_active_q || do_shadow),
      .writer_shadow_write_slot      (init_active_q ? init_slot : dst_base),
      .writer_shadow_write_width_log2(init_active_q ? 2'd2 : op_q.width_log2),
      .writer_shadow_write_rows      (init_active_q ? '0 : write_rows),
      .writer_shadow_write_flips     (init_active_q ? 2'd0 : csr_writer_inject_shadow),
      .shadow_writer_rows_q          (shadow_rows),
      .shadow_writer_single_error_q  (shadow_single),
      .shadow_writer_double_error_q  (shadow_double)
  );

  assign mirror_write_en = init_active_q || do_bank;
  assign mirror_wdata = init_active_q ? '0 : merged_valid;

  sol_ram_1p #(
      .DEPTH(NUM_QUADS),
      .WIDTH(MAX_GROUP)
  ) u_mirror (
      .clk  (clk),
      .en   (mirror_write_en || mirror_read_en),
      .we   (mirror_write_en),
      .addr (init_active_q ? init_quad_q : quad_of(dst_base)),
      .wdata(mirror_wdata),
      .rdata(mirror_rdata)
  );

  // BANK WRITE
  logic bank_write_en_q;
  bank_write_t bank_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_en_q <= 1'b0;
    end else begin
      bank_write_en_q <= init_active_q || do_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (init_active_q || do_bank) begin
      bank_write_q <= init_active_q ? bank_init : bank_next;
    end
  end

  always_comb begin
    writer_bank_write = bank_write_q;
    writer_bank_write.en = bank_write_en_q;
  end

  // DELAYED AD WRITE AND HIT OPERATION
  // Stage 0 holds the write in the cycle of its bank write, so the output
  // register is exactly AD_WRITE_DELAY cycles behind it.
  ad_write_t [AD_WRITE_DELAY-1:0] ad_pipe_q;
  hit_op_t   [AD_WRITE_DELAY-1:0] hit_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_pipe_q <= '0;
      hit_pipe_q <= '0;
      writer_adram_write <= '0;
      writer_csr_hit_op <= '0;
    end else begin
      ad_pipe_q[0]  <= ad_next;
      hit_pipe_q[0] <= hit_next;
      for (int stage = 1; stage < AD_WRITE_DELAY; stage++) begin
        ad_pipe_q[stage]  <= ad_pipe_q[stage-1];
        hit_pipe_q[stage] <= hit_pipe_q[stage-1];
      end
      writer_adram_write <= ad_pipe_q[AD_WRITE_DELAY-1];
      writer_csr_hit_op  <= hit_pipe_q[AD_WRITE_DELAY-1];
    end
  end

  assign query_done = phase_q == PHASE_QUERY && writer_csr_hit_op.op == HIT_QUERY;

  // SEARCH COUNT AND STAMP
  // The stamp counts the searches up to and including the cycle of the
  // bank write, because a search in that cycle still sees the old rows.
  seq_t search_seq_next;
  logic effect_q;
  logic effect_respond_q;
  slot_status_e effect_status_q;
  slot_t effect_err_slot_q;
  owner_t effect_owner_q;
  seq_t query_stamp_q;

  assign search_seq_next = writer_cmd_search_seq + seq_t'(keybld_writer_search_valid_q5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_cmd_search_seq <= '0;
    end else if (keybld_writer_search_valid_q5) begin
      writer_cmd_search_seq <= search_seq_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effect_q <= 1'b0;
      effect_respond_q <= 1'b0;
    end else begin
      effect_q <= commit;
      effect_respond_q <= commit && op_from_engine_q && !op_is_query;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      effect_status_q   <= (op_reads_shadow && read_failed) ? SOP_SHADOW_ERR : SOP_OK;
      effect_err_slot_q <= (op_reads_shadow && read_failed) ? error_slot : '0;
      effect_owner_q    <= (op_is_check && !read_failed) ? shadow_rows[0].owner : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (effect_q) begin
      query_stamp_q <= search_seq_next;
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_cmd_resp_valid <= 1'b0;
      writer_cmd_resp <= '0;
    end else begin
      writer_cmd_resp_valid <= effect_respond_q || (query_done && op_from_engine_q);
      if (effect_respond_q) begin
        writer_cmd_resp.status <= effect_status_q;
        writer_cmd_resp.stamp <= search_seq_next;
        writer_cmd_resp.hit <= 1'b0;
        writer_cmd_resp.err_slot <= effect_err_slot_q;
        writer_cmd_resp.owner <= effect_owner_q;
      end else if (query_done) begin
        writer_cmd_resp.status <= SOP_OK;
        writer_cmd_resp.stamp <= query_stamp_q;
        writer_cmd_resp.hit <= csr_writer_hit_bit;
        writer_cmd_resp.err_slot <= '0;
        writer_cmd_resp.owner <= '0;
      end
    end
  end

  // SHADOW ERROR REPORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_csr_shadow_err <= 1'b0;
      writer_csr_shadow_err_slot <= '0;
      writer_csr_shadow_fixed <= 1'b0;
    end else begin
      writer_csr_shadow_err   <= do_error;
      writer_csr_shadow_fixed <= do_fixed;
      if (do_error) begin
        writer_csr_shadow_err_slot <= error_slot;
      end
    end
  end

  // VALID COUNTS
  logic count_en_q;
  bank_idx_t count_bank_q;
  logic [MAX_GROUP-1:0] count_old_q;
  logic [MAX_GROUP-1:0] count_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_en_q <= 1'b0;
    end else begin
      count_en_q <= do_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (do_bank) begin
      count_bank_q <= dst_base.bank;
      count_old_q  <= mirror_valid_q;
      count_new_q  <= merged_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_valid_count <= '0;
    end else if (count_en_q) begin
      writer_valid_count[count_bank_q] <= writer_valid_count[count_bank_q] +
          COUNT_W'(ones(count_new_q)) - COUNT_W'(ones(count_old_q));
    end
  end

endmodule
