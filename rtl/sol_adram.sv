// Associated-data RAMs of the banks, read by the lookup winners.
module sol_adram
  import sol_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  winner_t         prio_adram_route_win_q8,
    input  winner_t         prio_adram_acl_win_q8,
    input  ad_write_t       writer_adram_write,
    output ad_t             adram_result_route_data_q10,
    output ad_t             adram_result_acl_data_q10,
    output logic            adram_result_route_err_q10,
    output logic            adram_result_acl_err_q10,
    output logic      [1:0] adram_csr_corrected_q10,      // {acl, route}
    output logic      [1:0] adram_csr_uncorrectable_q10,  // {acl, route}
    output slot_t           adram_csr_err_slot_q10,
    output logic            adram_writer_refresh_valid,
    input  logic            adram_writer_refresh_ready,
    output slot_t           adram_writer_refresh_slot,
    output logic            adram_csr_refresh_drop        // either side dropped a request
);

  localparam int NUM_SIDES = 2;  // 0 route, 1 ACL
  localparam int SIDE_ROUTE = 0;
  localparam int SIDE_ACL = 1;
  localparam int REFRESH_DEPTH = 4;
  localparam int REFRESH_COUNT_W = $clog2(REFRESH_DEPTH + 1);
  localparam int SLOT_W = $bits(slot_t);

  if (AD_CODE_W != AD_W + $clog2(AD_W + $clog2(AD_W + 1) + 1) + 1) begin : g_bad_code_w
    $error("AD_CODE_W does not match the SECDED code of AD_W bits");
  end

  winner_t [NUM_SIDES-1:0] win_q8;

  assign win_q8[SIDE_ROUTE] = prio_adram_route_win_q8;
  assign win_q8[SIDE_ACL]   = prio_adram_acl_win_q8;

  // WRITE PORT
  logic [AD_CODE_W-1:0] write_code;
  logic [AD_CODE_W-1:0] write_flip_mask;
  logic [AD_CODE_W-1:0] ram_wr_data;

  sol_secded_enc #(
      .DATA_W(AD_W)
  ) u_enc (
      .data(writer_adram_write.data),
      .code(write_code)
  );

  // Injection inverts code bit 0, or bits 0 and 1
  always_comb begin
    write_flip_mask = '0;
    write_flip_mask[0] = writer_adram_write.inject_flips != 2'd0;
    write_flip_mask[1] = writer_adram_write.inject_flips[1];
  end

  assign ram_wr_data = write_code ^ write_flip_mask;

  // BANK RAMS
  // Route and ACL winners never share a bank, because each bank belongs to
  // one table, so every bank serves at most one read.
  logic [NUM_BANKS-1:0] ram_rd_en;
  logic [NUM_BANKS-1:0] ram_wr_en;
  logic [NUM_BANKS-1:0][AD_CODE_W-1:0] ram_rd_data_q9;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic route_sel;
    logic acl_sel;
    row_idx_t rd_row;

    assign route_sel = win_q8[SIDE_ROUTE].hit && win_q8[SIDE_ROUTE].slot.bank == bank_idx_t'(bank);
    assign acl_sel = win_q8[SIDE_ACL].hit && win_q8[SIDE_ACL].slot.bank == bank_idx_t'(bank);
    assign ram_rd_en[bank] = route_sel || acl_sel;
    assign rd_row = route_sel ? win_q8[SIDE_ROUTE].slot.row : win_q8[SIDE_ACL].slot.row;
    assign ram_wr_en[bank] = writer_adram_write.en && writer_adram_write.slot.bank == bank_idx_t'(bank);

    sol_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(AD_CODE_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en[bank]),
        .rd_addr(rd_row),
        .rd_data(ram_rd_data_q9[bank]),
        .wr_en  (ram_wr_en[bank]),
        .wr_addr(writer_adram_write.slot.row),
        .wr_data(ram_wr_data)
    );
  end

  // CHECK AND CORRECT
  logic  [NUM_SIDES-1:0] hit_q9;
  slot_t [NUM_SIDES-1:0] slot_q9;
  ad_t   [NUM_SIDES-1:0] fixed_data;
  logic  [NUM_SIDES-1:0] single_error;
  logic  [NUM_SIDES-1:0] double_error;
  logic  [NUM_SIDES-1:0] fail_q9;
  ad_t   [NUM_SIDES-1:0] data_q10;
  logic  [NUM_SIDES-1:0] corrected_q10;
  logic  [NUM_SIDES-1:0] uncorrectable_q10;
  slot_t [NUM_SIDES-1:0] fail_slot_q10;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_q9[side] <= 1'b0;
      end else begin
        hit_q9[side] <= win_q8[side].hit;
      end
    end

    always_ff @(posedge clk) begin
      if (win_q8[side].hit) begin
        slot_q9[side] <= win_q8[side].slot;
      end
    end

    sol_secded_dec #(
        .DATA_W(AD_W)
    ) u_dec (
        .code        (ram_rd_data_q9[slot_q9[side].bank]),
        .data        (fixed_data[side]),
        .single_error(single_error[side]),
        .double_error(double_error[side])
    );

    assign fail_q9[side] = hit_q9[side] && (single_error[side] || double_error[side]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        corrected_q10[side] <= 1'b0;
        uncorrectable_q10[side] <= 1'b0;
      end else begin
        corrected_q10[side] <= hit_q9[side] && single_error[side];
        uncorrectable_q10[side] <= hit_q9[side] && double_error[side];
      end
    end

    always_ff @(posedge clk) begin
      if (hit_q9[side]) begin
        data_q10[side] <= fixed_data[side];
      end
      if (fail_q9[side]) begin
        fail_slot_q10[side] <= slot_q9[side];
      end
    end
  end

  assign adram_result_route_data_q10 = data_q10[SIDE_ROUTE];
  assign adram_result_acl_data_q10 = data_q10[SIDE_ACL];
  assign adram_result_route_err_q10 = uncorrectable_q10[SIDE_ROUTE];
  assign adram_result_acl_err_q10 = uncorrectable_q10[SIDE_ACL];
  assign adram_csr_corrected_q10 = corrected_q10;
  assign adram_csr_uncorrectable_q10 = uncorrectable_q10;

  // ERROR CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adram_csr_err_slot_q10 <= '0;
    end else if (fail_q9[SIDE_ROUTE]) begin
      adram_csr_err_slot_q10 <= slot_q9[SIDE_ROUTE];
    end else if (fail_q9[SIDE_ACL]) begin
      adram_csr_err_slot_q10 <= slot_q9[SIDE_ACL];
    end
  end

  // REFRESH QUEUES
  // One queue per side, so two failing reads in one cycle both get a place.
  logic  [NUM_SIDES-1:0] refresh_push;
  logic  [NUM_SIDES-1:0] refresh_in_ready;
  logic  [NUM_SIDES-1:0] refresh_pending;
  logic  [NUM_SIDES-1:0] refresh_pop;
  slot_t [NUM_SIDES-1:0] refresh_pending_slot;

  // A burst of lookups on one bad word queues it once: a request for the
  // side's latest queued slot is merged while the writer has not taken it.
  logic                  refresh_taken;
  assign refresh_taken = adram_writer_refresh_valid && adram_writer_refresh_ready;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_queue
    logic [REFRESH_COUNT_W-1:0] unused_count;
    logic                       request;
    logic                       repeat_request;
    slot_t                      last_slot_q;
    logic                       last_waiting_q;

    assign request = corrected_q10[side] || uncorrectable_q10[side];
    assign repeat_request = last_waiting_q && (last_slot_q == fail_slot_q10[side]);
    assign refresh_push[side] = request && !repeat_request;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_slot_q    <= '0;
        last_waiting_q <= 1'b0;
      end else if (refresh_push[side]) begin
        last_slot_q    <= fail_slot_q10[side];
        last_waiting_q <= 1'b1;
      end else if (refresh_taken && adram_writer_refresh_slot == last_slot_q) begin
        last_waiting_q <= 1'b0;
      end
    end

    sol_fifo #(
        .DEPTH(REFRESH_DEPTH),
        .WIDTH(SLOT_W)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (refresh_push[side]),
        .in_ready (refresh_in_ready[side]),
        .in_data  (fail_slot_q10[side]),
        .out_valid(refresh_pending[side]),
        .out_ready(refresh_pop[side]),
        .out_data (refresh_pending_slot[side]),
        .count    (unused_count)
    );
  end

  assign adram_csr_refresh_drop = |(refresh_push & ~refresh_in_ready);

  // REFRESH OUTPUT
  // The two queues take turns when both hold requests.
  logic refresh_load;
  logic pick_acl;
  logic prefer_acl_q;

  assign refresh_load = !adram_writer_refresh_valid || adram_writer_refresh_ready;
  assign pick_acl = refresh_pending[SIDE_ACL] && (!refresh_pending[SIDE_ROUTE] || prefer_acl_q);
  assign refresh_pop[SIDE_ROUTE] = refresh_load && refresh_pending[SIDE_ROUTE] && !pick_acl;
  assign refresh_pop[SIDE_ACL] = refresh_load && pick_acl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adram_writer_refresh_valid <= 1'b0;
      prefer_acl_q <= 1'b0;
    end else if (refresh_load) begin
      adram_writer_refresh_valid <= |refresh_pending;
      if (|refresh_pending) begin
        prefer_acl_q <= !pick_acl;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refresh_load && |refresh_pending) begin
      adram_writer_refresh_slot <= pick_acl ? refresh_pending_slot[SIDE_ACL] : refresh_pending_slot[SIDE_ROUTE];
    end
  end

endmodule
