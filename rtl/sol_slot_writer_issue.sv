// Arbiter, operation capture and shadow read stage of the slot writer.
module sol_slot_writer_issue
  import sol_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            cmd_writer_op_valid,
    output logic            writer_cmd_op_ready,
    input  slot_op_t        cmd_writer_op,
    input  logic            adram_writer_refresh_valid,
    output logic            writer_adram_refresh_ready,
    input  slot_t           adram_writer_refresh_slot,
    input  logic            adram_writer_refresh_poison,
    input  logic            scrub_writer_refresh_valid,
    output logic            writer_scrub_refresh_ready,
    input  slot_t           scrub_writer_refresh_slot,
    input  logic            scrub_writer_fix_valid,
    output logic            writer_scrub_fix_ready,
    input  slot_t           scrub_writer_fix_slot,
    input  bank_map_t       bankmap_writer_map,
    input  logic            commit_issue_init_done,
    input  logic            commit_issue_read_blocked,
    input  logic            commit_issue_query_done,
    input  logic            commit_issue_query_skipped,
    output logic            issue_commit_read_en,
    output slot_t           issue_commit_read_slot,
    output logic      [1:0] issue_commit_read_width_log2,
    output logic            issue_commit_op_valid,
    output logic            issue_commit_op_engine,
    output slot_op_t        issue_commit_op,
    output logic            issue_commit_query_wait
);

  // Repair ports and pacing
  localparam int PACE_OPS = 8;  // engine operations between two repairs in a command
  localparam int PACE_WINDOW = 8;  // cycles after an engine operation that count as a command
  localparam int PACE_COUNT_W = $clog2(PACE_OPS + 1);
  localparam int PACE_WINDOW_W = $clog2(PACE_WINDOW + 1);
  localparam int NUM_REPAIR = 3;
  localparam int REPAIR_ADRAM = 0;
  localparam int REPAIR_SCRUB_REFRESH = 1;
  localparam int REPAIR_SCRUB_FIX = 2;

  typedef struct packed {
    logic     engine;  // issued by the engine port, so it is answered
    slot_op_t op;
  } stage_op_t;

  function automatic slot_t group_base(slot_t slot, logic [1:0] width_log2);
    slot_t base;
    base = slot;
    if (width_log2 != 2'd0) base.row[0] = 1'b0;
    if (width_log2[1]) base.row[1] = 1'b0;
    return base;
  endfunction

  function automatic logic reads_shadow(slot_op_e op);
    return op inside {SOP_MOVE, SOP_REFRESH, SOP_CHECK, SOP_SHADOW_FIX};
  endfunction

  function automatic logic [NUM_REPAIR-1:0] first_port(logic [NUM_REPAIR-1:0] ports);
    return ports & (~ports + 1'b1);
  endfunction

  // ARBITER
  // The repair ports go round robin among themselves. Outside a command a
  // repair and an engine operation take turns. While the engine streams
  // operations, a repair waits for PACE_OPS engine operations since the last
  // one and then goes first, so a long command is slowed by at most one
  // repair in PACE_OPS operations and a waiting port is served within
  // NUM_REPAIR turns.
  logic capture_ok;
  logic engine_grant;
  logic op_capture;
  logic paced;
  logic repair_due;
  logic [PACE_WINDOW_W-1:0] pace_window_q;
  logic [PACE_COUNT_W-1:0] pace_count_q;  // engine operations since the last repair
  logic [NUM_REPAIR-1:0] repair_valid;
  logic [NUM_REPAIR-1:0] repair_after;
  logic [NUM_REPAIR-1:0] repair_next;
  logic repair_turn;
  logic [NUM_REPAIR-1:0] repair_grant;
  logic [NUM_REPAIR-1:0] repair_after_q;  // ports after the last one served
  logic repair_last_q;  // the last grant went to a repair
  logic read_valid_q;
  logic read_advance;
  logic query_wait_q;

  assign repair_valid = {
    scrub_writer_fix_valid, scrub_writer_refresh_valid, adram_writer_refresh_valid
  };
  assign repair_after = repair_valid & repair_after_q;
  assign repair_next = first_port((repair_after != '0) ? repair_after : repair_valid);
  assign capture_ok = commit_issue_init_done && (!query_wait_q || commit_issue_query_done) &&
      (!read_valid_q || read_advance);
  assign paced = pace_window_q != '0;
  assign repair_due = pace_count_q == PACE_COUNT_W'(PACE_OPS);

  // A due repair goes first even once the stream has paused, so it is never
  // passed a ninth time.
  always_comb begin
    repair_turn  = 1'b0;
    engine_grant = 1'b0;
    if (capture_ok) begin
      if (repair_valid != '0 &&
          (repair_due || (!paced && (!cmd_writer_op_valid || !repair_last_q)))) begin
        repair_turn = 1'b1;
      end else if (cmd_writer_op_valid) begin
        engine_grant = 1'b1;
      end
    end
  end

  assign repair_grant = repair_turn ? repair_next : '0;
  assign op_capture = engine_grant || (repair_grant != '0);
  assign writer_cmd_op_ready = engine_grant;
  assign writer_adram_refresh_ready = repair_grant[REPAIR_ADRAM];
  assign writer_scrub_refresh_ready = repair_grant[REPAIR_SCRUB_REFRESH];
  assign writer_scrub_fix_ready = repair_grant[REPAIR_SCRUB_FIX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_after_q <= '1;
      repair_last_q  <= 1'b0;
    end else if (repair_grant != '0) begin
      repair_after_q <= NUM_REPAIR'(~(({1'b0, repair_grant} << 1) - 1'b1));
      repair_last_q  <= 1'b1;
    end else if (engine_grant) begin
      repair_last_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_window_q <= '0;
      pace_count_q  <= PACE_COUNT_W'(PACE_OPS);
    end else begin
      if (engine_grant) begin
        pace_window_q <= PACE_WINDOW_W'(PACE_WINDOW);
      end else if (paced) begin
        pace_window_q <= pace_window_q - 1'b1;
      end
      if (repair_grant != '0) begin
        pace_count_q <= '0;
      end else if (engine_grant && !repair_due) begin
        pace_count_q <= pace_count_q + 1'b1;
      end
    end
  end

  // OPERATION CAPTURE
  // A refresh covers the whole aligned group of its row, at the width of
  // the bank's table, and a shadow fix covers the quad.
  slot_t refresh_slot;
  logic [1:0] refresh_width_log2;
  slot_op_t repair_op;
  slot_op_t engine_op;
  stage_op_t capture_op;

  assign refresh_slot = repair_grant[REPAIR_ADRAM] ? adram_writer_refresh_slot :
                                                   scrub_writer_refresh_slot;
  assign refresh_width_log2 = table_width_log2(bankmap_writer_map[refresh_slot.bank].table_id);

  always_comb begin
    repair_op = '0;
    if (repair_grant[REPAIR_SCRUB_FIX]) begin
      repair_op.op = SOP_SHADOW_FIX;
      repair_op.dst = group_base(scrub_writer_fix_slot, 2'd2);
      repair_op.src = group_base(scrub_writer_fix_slot, 2'd2);
      repair_op.width_log2 = 2'd2;
    end else begin
      repair_op.op = SOP_REFRESH;
      repair_op.poison = repair_grant[REPAIR_ADRAM] ? adram_writer_refresh_poison : 1'b1;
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

  assign capture_op.engine = engine_grant;
  assign capture_op.op = engine_grant ? engine_op : repair_op;

  // READ STAGE
  // Only the read stage holds, so the shadow store's own registers keep
  // step with the stages behind it. A read waits while an older operation
  // can still write its words or the shadow RAMs are busy with a write. A
  // HIT_QUERY is the last operation taken until its hit bit returns, so
  // answers stay in order.
  stage_op_t read_q;
  logic read_uses_shadow;
  logic read_hold;

  assign read_uses_shadow = reads_shadow(read_q.op.op);
  assign read_hold = read_uses_shadow && commit_issue_read_blocked;
  assign read_advance = read_valid_q && !read_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      query_wait_q <= 1'b0;
    end else begin
      if (op_capture) begin
        read_valid_q <= 1'b1;
      end else if (read_advance) begin
        read_valid_q <= 1'b0;
      end
      if (engine_grant && cmd_writer_op.op == SOP_HIT_QUERY) begin
        query_wait_q <= 1'b1;
      end else if (commit_issue_query_done || commit_issue_query_skipped) begin
        query_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_capture) begin
      read_q <= capture_op;
    end
  end

  assign issue_commit_read_en = read_advance && read_uses_shadow;
  assign issue_commit_read_slot = read_q.op.src;
  assign issue_commit_read_width_log2 = read_q.op.width_log2;
  assign issue_commit_op_valid = read_advance;
  assign issue_commit_op_engine = read_q.engine;
  assign issue_commit_op = read_q.op;
  assign issue_commit_query_wait = query_wait_q;

endmodule
