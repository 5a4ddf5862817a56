// Background parity sweep of the bank rows and ECC sweep of the shadow store.
module sol_scrub
  import sol_pkg::*;
#(
    parameter int SCRUB_BANK_INTERVAL = 4,  // cycles between bank reads
    parameter int SCRUB_FIX_INTERVAL  = 16  // cycles between shadow fix requests
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       writer_scrub_init_done,
    input  logic                       csr_scrub_bank_en,
    input  logic                       csr_scrub_shadow_en,
    output logic       [NUM_BANKS-1:0] scrub_bank_read_en,
    output row_idx_t                   scrub_bank_read_row,
    input  bank_read_t [NUM_BANKS-1:0] bank_scrub_read_data,
    output logic                       scrub_writer_refresh_valid,
    input  logic                       writer_scrub_refresh_ready,
    output slot_t                      scrub_writer_refresh_slot,
    output logic                       scrub_writer_fix_valid,
    input  logic                       writer_scrub_fix_ready,
    output slot_t                      scrub_writer_fix_slot,
    output logic                       scrub_csr_parity_err,
    output slot_t                      scrub_csr_parity_slot,
    output logic                       scrub_csr_bank_pass
);

  // A refreshed group reaches the bank six cycles after the writer accepts
  // the request. The next bank read waits this long after an accept, so a
  // second bad row of the same group is read after the rewrite.
  localparam int REFRESH_SETTLE = 8;
  localparam int BANK_WAIT = (SCRUB_BANK_INTERVAL > REFRESH_SETTLE) ?
      SCRUB_BANK_INTERVAL : REFRESH_SETTLE;
  localparam int BANK_TIMER_W = $clog2(BANK_WAIT + 1);
  localparam int FIX_TIMER_W = $clog2(SCRUB_FIX_INTERVAL + 1);
  localparam row_idx_t LAST_ROW = row_idx_t'(BANK_ROWS - 1);

  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int NUM_QUADS = NUM_ROWS / MAX_GROUP;
  localparam int QUAD_W = $clog2(NUM_QUADS);
  localparam int QUAD_ROW_W = ROW_IDX_W - LANE_W;
  localparam logic [QUAD_W-1:0] LAST_QUAD = QUAD_W'(NUM_QUADS - 1);

  if (SCRUB_BANK_INTERVAL < 1 || SCRUB_FIX_INTERVAL < 1) begin : gen_interval_check
    $error("scrub intervals must be at least one cycle");
  end

  typedef enum logic [2:0] {
    SWEEP_READY,    // waiting to read the row
    SWEEP_FIRST,    // first read in flight
    SWEEP_RECHECK,  // waiting to read the suspect banks again
    SWEEP_SECOND,   // second read in flight
    SWEEP_REPAIR    // refreshes of the row being requested
  } sweep_e;

  // BANK READ PACING
  sweep_e                      sweep_q;
  row_idx_t                    sweep_row_q;
  logic     [BANK_TIMER_W-1:0] bank_timer_q;
  logic                        bank_go;
  logic                        read_first;
  logic                        read_second;
  logic     [   NUM_BANKS-1:0] suspect_q;
  logic                        refresh_accept;

  assign bank_go = writer_scrub_init_done && csr_scrub_bank_en && bank_timer_q == '0;
  assign read_first = sweep_q == SWEEP_READY && bank_go;
  assign read_second = sweep_q == SWEEP_RECHECK && bank_go;
  assign refresh_accept = scrub_writer_refresh_valid && writer_scrub_refresh_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_timer_q <= '0;
    end else if (read_first || read_second) begin
      bank_timer_q <= BANK_TIMER_W'(SCRUB_BANK_INTERVAL - 1);
    end else if (refresh_accept) begin
      bank_timer_q <= BANK_TIMER_W'(REFRESH_SETTLE - 1);
    end else if (bank_timer_q != '0) begin
      bank_timer_q <= bank_timer_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_bank_read_en <= '0;
    end else begin
      scrub_bank_read_en <= read_first ? '1 : (read_second ? suspect_q : '0);
    end
  end

  assign scrub_bank_read_row = sweep_row_q;

  // PARITY CHECK
  // The reduction of every bank gets a cycle of its own after the bank's
  // read register.
  logic [NUM_BANKS-1:0] row_bad;
  logic [NUM_BANKS-1:0] bad_q;
  logic                 parity_stage_q;
  logic                 result_valid_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_parity
    assign row_bad[bank] = bank_scrub_read_data[bank].valid && (^{
        bank_scrub_read_data[bank].x,
        bank_scrub_read_data[bank].y,
        bank_scrub_read_data[bank].row_valid
    } != bank_scrub_read_data[bank].parity);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_stage_q <= 1'b0;
      result_valid_q <= 1'b0;
      bad_q <= '0;
    end else begin
      parity_stage_q <= |scrub_bank_read_en;
      result_valid_q <= parity_stage_q;
      if (parity_stage_q) begin
        bad_q <= row_bad;
      end
    end
  end

  // ROW CHECK
  logic [NUM_BANKS-1:0] confirmed;
  logic [NUM_BANKS-1:0] repair_q;
  logic                 first_clean;
  logic                 second_clean;
  logic                 repair_done;
  logic                 row_done;

  assign confirmed = suspect_q & bad_q;
  assign first_clean = sweep_q == SWEEP_FIRST && result_valid_q && bad_q == '0;
  assign second_clean = sweep_q == SWEEP_SECOND && result_valid_q && confirmed == '0;
  assign repair_done = sweep_q == SWEEP_REPAIR && repair_q == '0 && !scrub_writer_refresh_valid;
  assign row_done = first_clean || second_clean || repair_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q   <= SWEEP_READY;
      suspect_q <= '0;
    end else begin
      case (sweep_q)
        SWEEP_READY: begin
          if (read_first) sweep_q <= SWEEP_FIRST;
        end
        SWEEP_FIRST: begin
          if (result_valid_q) begin
            sweep_q   <= (bad_q == '0) ? SWEEP_READY : SWEEP_RECHECK;
            suspect_q <= bad_q;
          end
        end
        SWEEP_RECHECK: begin
          if (read_second) sweep_q <= SWEEP_SECOND;
        end
        SWEEP_SECOND: begin
          if (result_valid_q) begin
            sweep_q <= (confirmed == '0) ? SWEEP_READY : SWEEP_REPAIR;
          end
        end
        SWEEP_REPAIR: begin
          if (repair_done) sweep_q <= SWEEP_READY;
        end
        default: sweep_q <= SWEEP_READY;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row_q <= '0;
      scrub_csr_bank_pass <= 1'b0;
    end else begin
      scrub_csr_bank_pass <= row_done && sweep_row_q == LAST_ROW;
      if (row_done) begin
        sweep_row_q <= (sweep_row_q == LAST_ROW) ? '0 : sweep_row_q + 1'b1;
      end
    end
  end

  // REFRESH REQUESTS
  // Confirmed banks are requested lowest first. A cleared enable holds the
  // remaining banks, but a request already raised stays up until accepted.
  bank_idx_t                 repair_bank;
  logic                      refresh_load;
  logic      [NUM_BANKS-1:0] repair_next;

  always_comb begin
    repair_bank = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (repair_q[bank]) repair_bank = bank_idx_t'(bank);
    end
  end

  assign refresh_load = sweep_q == SWEEP_REPAIR && repair_q != '0 && csr_scrub_bank_en &&
      (!scrub_writer_refresh_valid || writer_scrub_refresh_ready);

  // The load and the clear fall in different sweep states. The next value
  // holds by default, so the equivalence reference gets no x arm.
  always_comb begin
    repair_next = repair_q;
    if (sweep_q == SWEEP_SECOND && result_valid_q) begin
      repair_next = confirmed;
    end else if (refresh_load) begin
      repair_next[repair_bank] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_q <= '0;
    end else begin
      repair_q <= repair_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_writer_refresh_valid <= 1'b0;
      scrub_writer_refresh_slot  <= '0;
    end else if (refresh_load) begin
      scrub_writer_refresh_valid <= 1'b1;
      scrub_writer_refresh_slot.bank <= repair_bank;
      scrub_writer_refresh_slot.row <= sweep_row_q;
    end else if (writer_scrub_refresh_ready) begin
      scrub_writer_refresh_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_csr_parity_err  <= 1'b0;
      scrub_csr_parity_slot <= '0;
    end else begin
      scrub_csr_parity_err <= refresh_accept;
      if (refresh_accept) begin
        scrub_csr_parity_slot <= scrub_writer_refresh_slot;
      end
    end
  end

  // SHADOW SWEEP
  logic [     QUAD_W-1:0] quad_q;
  logic [FIX_TIMER_W-1:0] fix_timer_q;
  logic                   fix_raise;
  logic                   fix_accept;

  assign fix_raise = writer_scrub_init_done && csr_scrub_shadow_en && fix_timer_q == '0 &&
      !scrub_writer_fix_valid;
  assign fix_accept = scrub_writer_fix_valid && writer_scrub_fix_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_timer_q <= '0;
    end else if (fix_raise || fix_timer_q != '0) begin
      fix_timer_q <= fix_raise ? FIX_TIMER_W'(SCRUB_FIX_INTERVAL - 1) : fix_timer_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_writer_fix_valid <= 1'b0;
      quad_q <= '0;
    end else begin
      // A raise needs the request down and an accept needs it up.
      if (fix_raise || fix_accept) begin
        scrub_writer_fix_valid <= fix_raise;
      end
      if (fix_accept) begin
        quad_q <= (quad_q == LAST_QUAD) ? '0 : quad_q + 1'b1;
      end
    end
  end

  // Flat row 4q is bank 4q / BANK_ROWS, row 4q % BANK_ROWS.
  if (NUM_BANKS > 1) begin : gen_fix_bank
    assign scrub_writer_fix_slot.bank = bank_idx_t'(quad_q[QUAD_W-1:QUAD_ROW_W]);
  end else begin : gen_fix_one_bank
    assign scrub_writer_fix_slot.bank = '0;
  end
  assign scrub_writer_fix_slot.row = {quad_q[QUAD_ROW_W-1:0], LANE_W'(0)};

endmodule
