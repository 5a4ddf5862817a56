// AXI4-Lite registers, configuration tables, hit bits, counters and interrupt.
module sol_csr
  import sol_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // Configuration to the key builder
    output profile_table_t csr_keybld_profiles,
    output range_table_t   csr_keybld_ranges,
    input  seq_t           keybld_csr_next_seq,

    // Status
    input logic                                    writer_init_done,
    input logic                                    cmd_csr_busy,
    input logic      [NUM_TABLES-1:0]              cmd_csr_table_managed,
    input logic      [NUM_TABLES-1:0]              cmd_csr_table_frozen,
    input bank_map_t                               bankmap_csr_map,
    input logic      [ NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,

    // Events
    input  logic  [NUM_TABLES-1:0] result_csr_lookup_q11,
    input  logic  [NUM_TABLES-1:0] result_csr_hit_q11,
    input  logic  [NUM_TABLES-1:0] cmd_csr_update,
    input  logic                   cmd_csr_error,
    input  logic  [           1:0] adram_csr_corrected_q10,
    input  logic  [           1:0] adram_csr_uncorrectable_q10,
    input  slot_t                  adram_csr_err_slot_q10,
    input  logic  [           1:0] adram_csr_refresh_drop,
    input  logic                   writer_csr_shadow_err,
    input  slot_t                  writer_csr_shadow_err_slot,
    input  logic                   writer_csr_shadow_fixed,
    input  logic                   scrub_csr_parity_err,
    input  slot_t                  scrub_csr_parity_slot,
    input  logic                   scrub_csr_bank_pass,
    output logic                   csr_scrub_bank_en,
    output logic                   csr_scrub_shadow_en,

    // Hit bits
    input  winner_t prio_csr_route_win_q8,
    input  winner_t prio_csr_acl_win_q8,
    input  hit_op_t writer_csr_hit_op,
    output logic    csr_writer_hit_bit,

    // Error injection
    output logic [1:0] csr_writer_inject_ad,
    output logic [1:0] csr_writer_inject_shadow,
    output logic       csr_writer_inject_parity,
    input  logic [2:0] writer_csr_inject_used,

    // Per-entry counters
    output logic                              csr_stats_req_valid,
    output stats_req_t                        csr_stats_req,
    input  logic                              stats_csr_resp_valid,
    input  stats_resp_t                       stats_csr_resp,
    output stats_inject_t                     csr_stats_inject,
    input  logic                              stats_csr_inject_used,
    input  logic          [NUM_CNT_KINDS-1:0] stats_csr_uncorrectable,
    input  cnt_id_t       [NUM_CNT_KINDS-1:0] stats_csr_err_index,

    output logic irq
);

  // ADDRESS MAP
  localparam logic [CSR_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CONFIG = 16'h0004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SEQ = 16'h000C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_TEST = 16'h0018;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ERR_INJECT = 16'h001C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TABLE_MODES = 16'h0020;
  localparam logic [CSR_ADDR_W-1:0] ADDR_VERSION = 16'h0024;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SCRUB_CTRL = 16'h0030;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SCRUB_PASSES = 16'h0034;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PARITY_ERR_CNT = 16'h0038;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PARITY_ERR_SLOT = 16'h003C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_BANK_MAP = 16'h0040;
  localparam logic [CSR_ADDR_W-1:0] ADDR_VALID_COUNT = 16'h0080;
  localparam logic [CSR_ADDR_W-1:0] ADDR_LOOKUP_CNT = 16'h0100;
  localparam logic [CSR_ADDR_W-1:0] ADDR_AD_CORR_CNT = 16'h0140;
  localparam logic [CSR_ADDR_W-1:0] ADDR_AD_UNCORR_CNT = 16'h0144;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CMD_ERR_CNT = 16'h0148;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SHADOW_ERR_CNT = 16'h014C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_AD_ERR_SLOT = 16'h0150;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SHADOW_ERR_SLOT = 16'h0154;
  localparam logic [CSR_ADDR_W-1:0] ADDR_REFRESH_DROP_CNT = 16'h0158;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_SEL = 16'h0160;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_CMD = 16'h0164;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_STATUS = 16'h0168;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_BOUNDARY = 16'h016C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_PKT_LO = 16'h0170;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_PKT_HI = 16'h0174;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_BYTE_LO = 16'h0178;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_BYTE_HI = 16'h017C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_ERR_CNT = 16'h0180;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CNT_ERR_SLOT = 16'h0184;
  localparam logic [CSR_ADDR_W-1:0] ADDR_RANGE = 16'h0200;
  localparam logic [CSR_ADDR_W-1:0] ADDR_PROFILE = 16'h0400;
  localparam logic [CSR_ADDR_W-1:0] ADDR_HIT = 16'h1000;

  localparam logic [31:0] ID_VALUE = 32'h534F_4C54;
  localparam int NUM_RANGE_REGS = 2 * NUM_RANGES;
  localparam int PROFILE_WORDS = 16;
  localparam int HIT_WORDS = NUM_ROWS / 32;
  localparam int HIT_WORD_W = $clog2(HIT_WORDS);
  localparam int MAP_WORDS = (NUM_BANKS + 3) / 4;
  localparam int NUM_EVENT_CNT = 8;
  localparam int NUM_TABLE_CNT = 3;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ADDRESS FIELDS
  // A register array is indexed by the fields of the word address below its
  // region base.
  localparam int BYTE_OFFSET_W = 2;
  localparam int WORD_W = CSR_ADDR_W - BYTE_OFFSET_W;
  localparam int RANGE_INDEX_W = $clog2(NUM_RANGE_REGS);
  localparam int PROFILE_WORD_W = $clog2(PROFILE_WORDS);
  localparam int TABLE_W = $clog2(NUM_TABLES);
  localparam int TABLE_CNT_W = 2;  // LOOKUP_CNT, HIT_CNT, UPDATE_CNT and a reserved word

  typedef struct packed {
    logic [WORD_W-1:0]        word;
    logic [BYTE_OFFSET_W-1:0] byte_offset;
  } word_addr_t;

  typedef struct packed {
    logic [WORD_W-RANGE_INDEX_W-1:0] region;
    logic [RANGE_INDEX_W-1:0]        index;
  } range_addr_t;

  typedef struct packed {
    logic [WORD_W-PROFILE_W-PROFILE_WORD_W-1:0] region;
    logic [PROFILE_W-1:0]                       profile;
    logic [PROFILE_WORD_W-1:0]                  word;
  } profile_addr_t;

  typedef struct packed {
    logic [WORD_W-TABLE_W-TABLE_CNT_W-1:0] region;
    logic [TABLE_W-1:0]                    table_id;
    logic [TABLE_CNT_W-1:0]                counter;
  } table_cnt_addr_t;

  localparam range_addr_t RANGE_BASE = range_addr_t'(ADDR_RANGE >> BYTE_OFFSET_W);
  localparam profile_addr_t PROFILE_BASE = profile_addr_t'(ADDR_PROFILE >> BYTE_OFFSET_W);
  localparam table_cnt_addr_t TABLE_CNT_BASE = table_cnt_addr_t'(ADDR_LOOKUP_CNT >> BYTE_OFFSET_W);

  // Table counter words
  localparam int TABLE_CNT_LOOKUP = 0;
  localparam int TABLE_CNT_HIT = 1;
  localparam int TABLE_CNT_UPDATE = 2;

  // Misc counter slots
  localparam int CNT_AD_CORR = 0;
  localparam int CNT_AD_UNCORR = 1;
  localparam int CNT_CMD_ERR = 2;
  localparam int CNT_SHADOW_ERR = 3;
  localparam int CNT_REFRESH_DROP = 4;
  localparam int CNT_SCRUB_PASS = 5;
  localparam int CNT_PARITY_ERR = 6;
  localparam int CNT_STATS_ERR = 7;

  // ACCESS SEQUENCER
  // One access at a time, a write before a read when both wait.
  typedef enum logic [2:0] {
    AXIL_IDLE,
    AXIL_WRITE,
    AXIL_WRITE_RESP,
    AXIL_READ_DECODE,
    AXIL_READ_SELECT,
    AXIL_READ_RESP
  } axil_state_e;

  axil_state_e                  axil_state_q;
  logic        [CSR_ADDR_W-1:0] axil_addr_q;
  logic        [          31:0] axil_wdata_q;
  logic                         axil_wfull_q;
  logic                         axil_ready_q;  // high from the first cycle out of reset

  logic                         write_take;
  logic                         read_take;
  logic                         write_do;  // one-cycle register write strobe
  logic                         write_ok;

  assign write_take = (axil_state_q == AXIL_IDLE) && axil_ready_q && s_axil_awvalid &&
                      s_axil_wvalid;
  assign read_take = (axil_state_q == AXIL_IDLE) && axil_ready_q && !write_take && s_axil_arvalid;
  assign write_do = (axil_state_q == AXIL_WRITE);

  // Protection attributes carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  assign s_axil_awready = write_take;
  assign s_axil_wready = write_take;
  assign s_axil_arready = read_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_ready_q <= 1'b0;
    end else begin
      axil_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_state_q <= AXIL_IDLE;
    end else begin
      case (axil_state_q)
        AXIL_IDLE: begin
          if (write_take || read_take) begin
            axil_state_q <= write_take ? AXIL_WRITE : AXIL_READ_DECODE;
          end
        end
        AXIL_WRITE:       axil_state_q <= AXIL_WRITE_RESP;
        AXIL_WRITE_RESP:  if (s_axil_bready) axil_state_q <= AXIL_IDLE;
        AXIL_READ_DECODE: axil_state_q <= AXIL_READ_SELECT;
        AXIL_READ_SELECT: axil_state_q <= AXIL_READ_RESP;
        AXIL_READ_RESP:   if (s_axil_rready) axil_state_q <= AXIL_IDLE;
        default:          axil_state_q <= AXIL_IDLE;
      endcase
    end
  end

  // The two takes never coincide. Each register is loaded by a plain mux
  // rather than an else-if chain, which the equivalence reference would
  // close with an x arm.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_addr_q  <= '0;
      axil_wfull_q <= 1'b0;
    end else if (write_take || read_take) begin
      axil_addr_q  <= write_take ? s_axil_awaddr : s_axil_araddr;
      axil_wfull_q <= write_take && (s_axil_wstrb == 4'hF);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_wdata_q <= '0;
    end else if (write_take) begin
      axil_wdata_q <= s_axil_wdata;
    end
  end

  // ADDRESS DECODE
  logic                                 addr_is_range;
  logic                                 addr_is_profile;
  logic                                 addr_is_hit;
  logic                                 addr_is_map;
  logic                                 addr_is_valid_count;
  logic                                 addr_is_table_cnt;
  logic            [ RANGE_INDEX_W-1:0] addr_range_index;
  logic            [     PROFILE_W-1:0] addr_profile_index;
  logic            [PROFILE_WORD_W-1:0] addr_profile_word;
  logic            [    HIT_WORD_W-1:0] addr_hit_word;
  logic                                 addr_aligned;
  logic                                 addr_known;
  word_addr_t                           word_addr;
  range_addr_t                          range_addr;
  profile_addr_t                        profile_addr;
  table_cnt_addr_t                      table_cnt_addr;

  assign word_addr = word_addr_t'(axil_addr_q);
  assign range_addr = range_addr_t'(word_addr.word);
  assign profile_addr = profile_addr_t'(word_addr.word);
  assign table_cnt_addr = table_cnt_addr_t'(word_addr.word);

  assign addr_range_index = range_addr.index;
  assign addr_profile_index = profile_addr.profile;
  assign addr_profile_word = profile_addr.word;
  assign addr_hit_word = HIT_WORD_W'(word_addr.word);
  assign addr_aligned = (word_addr.byte_offset == '0);

  assign addr_is_range = (range_addr.region == RANGE_BASE.region) && addr_aligned;
  assign addr_is_profile = (profile_addr.region == PROFILE_BASE.region) && addr_aligned;
  assign addr_is_hit = (axil_addr_q >= ADDR_HIT) &&
                       (axil_addr_q < ADDR_HIT + CSR_ADDR_W'(4 * HIT_WORDS)) && addr_aligned;
  assign addr_is_map = (axil_addr_q >= ADDR_BANK_MAP) &&
                       (axil_addr_q < ADDR_BANK_MAP + CSR_ADDR_W'(4 * MAP_WORDS)) && addr_aligned;
  assign addr_is_valid_count = (axil_addr_q >= ADDR_VALID_COUNT) &&
                               (axil_addr_q < ADDR_VALID_COUNT + CSR_ADDR_W'(4 * NUM_BANKS)) &&
                               addr_aligned;
  assign addr_is_table_cnt = (table_cnt_addr.region == TABLE_CNT_BASE.region) &&
                             (int'(table_cnt_addr.counter) < NUM_TABLE_CNT) && addr_aligned;

  always_comb begin
    case (axil_addr_q)
      ADDR_ID, ADDR_CONFIG, ADDR_STATUS, ADDR_SEQ, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
      ADDR_IRQ_TEST, ADDR_ERR_INJECT, ADDR_TABLE_MODES, ADDR_VERSION, ADDR_SCRUB_CTRL,
      ADDR_SCRUB_PASSES, ADDR_PARITY_ERR_CNT, ADDR_PARITY_ERR_SLOT, ADDR_AD_CORR_CNT,
      ADDR_AD_UNCORR_CNT, ADDR_CMD_ERR_CNT, ADDR_SHADOW_ERR_CNT, ADDR_AD_ERR_SLOT,
      ADDR_SHADOW_ERR_SLOT, ADDR_REFRESH_DROP_CNT, ADDR_CNT_SEL, ADDR_CNT_CMD, ADDR_CNT_STATUS,
      ADDR_CNT_BOUNDARY, ADDR_CNT_PKT_LO, ADDR_CNT_PKT_HI, ADDR_CNT_BYTE_LO, ADDR_CNT_BYTE_HI,
      ADDR_CNT_ERR_CNT, ADDR_CNT_ERR_SLOT:
      addr_known = 1'b1;
      default:
      addr_known = addr_is_range || addr_is_profile || addr_is_hit || addr_is_map ||
                   addr_is_valid_count || addr_is_table_cnt;
    endcase
  end

  assign write_ok = addr_known && axil_wfull_q;

  // Write strobes of the register groups
  logic wr_strobe;
  assign wr_strobe = write_do && write_ok;

  // PROFILE WORDS AND RANGES
  logic [  NUM_PROFILES-1:0][PROFILE_WORDS-1:0][31:0] profile_words_q;
  logic [NUM_RANGE_REGS-1:0][             31:0]       range_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_words_q <= '0;
    end else if (wr_strobe && addr_is_profile) begin
      profile_words_q[addr_profile_index][addr_profile_word] <= axil_wdata_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_words_q <= '0;
    end else if (wr_strobe && addr_is_range) begin
      range_words_q[addr_range_index] <= axil_wdata_q;
    end
  end

  // Register words to typed tables
  always_comb begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      csr_keybld_profiles[p].route_en = profile_words_q[p][0][0];
      csr_keybld_profiles[p].route_v6 = profile_words_q[p][0][1];
      csr_keybld_profiles[p].acl_en = profile_words_q[p][0][2];
      csr_keybld_profiles[p].acl_v6 = profile_words_q[p][0][3];
      csr_keybld_profiles[p].vrf_offset = profile_words_q[p][0][8+:HDR_OFFSET_W];
      csr_keybld_profiles[p].addr_offset = profile_words_q[p][0][16+:HDR_OFFSET_W];
      csr_keybld_profiles[p].src_port_offset = profile_words_q[p][0][24+:HDR_OFFSET_W];
      csr_keybld_profiles[p].dst_port_offset = profile_words_q[p][1][0+:HDR_OFFSET_W];
      csr_keybld_profiles[p].default_next_hop = profile_words_q[p][2][NEXT_HOP_W-1:0];
      csr_keybld_profiles[p].default_action = profile_words_q[p][3][ACTION_W-1:0];
      for (int k = 0; k < ACL_KEY_BYTES; k++) begin
        csr_keybld_profiles[p].acl_byte_sel[k] = profile_words_q[p][4+k/4][8*(k%4)+:BYTE_SEL_W];
      end
    end
    for (int i = 0; i < NUM_RANGE_REGS; i++) begin
      csr_keybld_ranges[i].lo = range_words_q[i][15:0];
      csr_keybld_ranges[i].hi = range_words_q[i][31:16];
    end
  end

  // Read-back view of a profile word: unnamed bits read 0
  function automatic logic [31:0] profile_word_mask(logic [PROFILE_WORD_W-1:0] word);
    case (word)
      4'd0:    return 32'h1F1F_1F0F;
      4'd1:    return 32'h0000_001F;
      4'd2:    return 32'h000F_FFFF;
      4'd3:    return 32'h00FF_FFFF;
      4'd14,
      4'd15:   return 32'h0000_0000;
      default: return 32'h3F3F_3F3F;
    endcase
  endfunction

  // IRQ
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_IRQ-1:0] irq_cause;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_test;

  assign irq_cause[IRQ_AD_CORRECTED] = |adram_csr_corrected_q10;
  assign irq_cause[IRQ_AD_UNCORRECTABLE] = |adram_csr_uncorrectable_q10;
  assign irq_cause[IRQ_SHADOW_ERROR] = writer_csr_shadow_err;
  assign irq_cause[IRQ_CMD_ERROR] = cmd_csr_error;
  assign irq_cause[IRQ_PARITY] = scrub_csr_parity_err;
  assign irq_cause[IRQ_SHADOW_CORRECTED] = writer_csr_shadow_fixed;
  assign irq_cause[IRQ_CNT_UNCORRECTABLE] = |stats_csr_uncorrectable;

  assign irq_clear = (wr_strobe && axil_addr_q == ADDR_IRQ_STATUS) ? axil_wdata_q[NUM_IRQ-1:0] : '0;
  assign irq_test = (wr_strobe && axil_addr_q == ADDR_IRQ_TEST) ? axil_wdata_q[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_cause | irq_test;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_strobe && axil_addr_q == ADDR_IRQ_ENABLE) begin
      irq_enable_q <= axil_wdata_q[NUM_IRQ-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ERROR INJECTION
  logic [8:0] inject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= '0;
    end else if (wr_strobe && axil_addr_q == ADDR_ERR_INJECT) begin
      inject_q <= axil_wdata_q[8:0];
    end else begin
      if (writer_csr_inject_used[0]) inject_q[1:0] <= 2'd0;
      if (writer_csr_inject_used[1]) inject_q[3:2] <= 2'd0;
      if (writer_csr_inject_used[2]) inject_q[4] <= 1'b0;
      if (stats_csr_inject_used) inject_q[6:5] <= 2'd0;
    end
  end

  assign csr_writer_inject_ad = inject_q[1:0];
  assign csr_writer_inject_shadow = inject_q[3:2];
  assign csr_writer_inject_parity = inject_q[4];

  // COUNTERS
  // A clearing write and an event in one cycle leave the counter at one.
  logic [   NUM_TABLES-1:0][NUM_TABLE_CNT-1:0][31:0] table_cnt_q;
  logic [NUM_EVENT_CNT-1:0][             31:0]       event_cnt_q;
  logic [   NUM_TABLES-1:0][NUM_TABLE_CNT-1:0]       table_inc;
  logic [NUM_EVENT_CNT-1:0]                          event_inc;
  logic [   NUM_TABLES-1:0][NUM_TABLE_CNT-1:0]       table_clr;
  logic [NUM_EVENT_CNT-1:0]                          event_clr;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      table_inc[t][TABLE_CNT_LOOKUP] = result_csr_lookup_q11[t];
      table_inc[t][TABLE_CNT_HIT] = result_csr_hit_q11[t];
      table_inc[t][TABLE_CNT_UPDATE] = cmd_csr_update[t];
      for (int c = 0; c < NUM_TABLE_CNT; c++) begin
        table_clr[t][c] = wr_strobe && addr_is_table_cnt &&
                          (table_cnt_addr.table_id == TABLE_W'(t)) &&
                          (table_cnt_addr.counter == TABLE_CNT_W'(c));
      end
    end
    event_inc[CNT_AD_CORR] = |adram_csr_corrected_q10;
    event_inc[CNT_AD_UNCORR] = |adram_csr_uncorrectable_q10;
    event_inc[CNT_CMD_ERR] = cmd_csr_error;
    event_inc[CNT_SHADOW_ERR] = writer_csr_shadow_err;
    event_inc[CNT_REFRESH_DROP] = |adram_csr_refresh_drop;
    event_inc[CNT_SCRUB_PASS] = scrub_csr_bank_pass;
    event_inc[CNT_PARITY_ERR] = scrub_csr_parity_err;
    event_inc[CNT_STATS_ERR] = |stats_csr_uncorrectable;
    event_clr = '0;
    event_clr[CNT_AD_CORR] = wr_strobe && (axil_addr_q == ADDR_AD_CORR_CNT);
    event_clr[CNT_AD_UNCORR] = wr_strobe && (axil_addr_q == ADDR_AD_UNCORR_CNT);
    event_clr[CNT_CMD_ERR] = wr_strobe && (axil_addr_q == ADDR_CMD_ERR_CNT);
    event_clr[CNT_SHADOW_ERR] = wr_strobe && (axil_addr_q == ADDR_SHADOW_ERR_CNT);
    event_clr[CNT_REFRESH_DROP] = wr_strobe && (axil_addr_q == ADDR_REFRESH_DROP_CNT);
    event_clr[CNT_SCRUB_PASS] = wr_strobe && (axil_addr_q == ADDR_SCRUB_PASSES);
    event_clr[CNT_PARITY_ERR] = wr_strobe && (axil_addr_q == ADDR_PARITY_ERR_CNT);
    event_clr[CNT_STATS_ERR] = wr_strobe && (axil_addr_q == ADDR_CNT_ERR_CNT);
  end

  // Both route and ACL errors of one lookup count as two
  logic [1:0] ad_corr_count;
  logic [1:0] ad_uncorr_count;
  logic [1:0] stats_err_count;
  assign ad_corr_count   = 2'(adram_csr_corrected_q10[0]) + 2'(adram_csr_corrected_q10[1]);
  assign ad_uncorr_count = 2'(adram_csr_uncorrectable_q10[0]) + 2'(adram_csr_uncorrectable_q10[1]);
  assign stats_err_count = 2'(stats_csr_uncorrectable[0]) + 2'(stats_csr_uncorrectable[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_cnt_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        for (int c = 0; c < NUM_TABLE_CNT; c++) begin
          if (table_clr[t][c] || table_inc[t][c]) begin
            table_cnt_q[t][c] <= table_clr[t][c] ? 32'(table_inc[t][c]) :
                                 table_cnt_q[t][c] + 32'(table_inc[t][c]);
          end
        end
      end
    end
  end

  logic [NUM_EVENT_CNT-1:0][31:0] event_step;

  always_comb begin
    for (int e = 0; e < NUM_EVENT_CNT; e++) begin
      event_step[e] = (e == CNT_AD_CORR) ? 32'(ad_corr_count) :
                      (e == CNT_AD_UNCORR) ? 32'(ad_uncorr_count) :
                      (e == CNT_REFRESH_DROP) ? 32'(adram_csr_refresh_drop) :
                      (e == CNT_STATS_ERR) ? 32'(stats_err_count) : 32'(event_inc[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_cnt_q <= '0;
    end else begin
      for (int e = 0; e < NUM_EVENT_CNT; e++) begin
        if (event_clr[e] || event_inc[e]) begin
          event_cnt_q[e] <= event_clr[e] ? event_step[e] : event_cnt_q[e] + event_step[e];
        end
      end
    end
  end

  // SCRUB CONTROL
  logic [1:0] scrub_ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_ctrl_q <= 2'b11;
    end else if (wr_strobe && axil_addr_q == ADDR_SCRUB_CTRL) begin
      scrub_ctrl_q <= axil_wdata_q[1:0];
    end
  end

  assign csr_scrub_bank_en   = scrub_ctrl_q[0];
  assign csr_scrub_shadow_en = scrub_ctrl_q[1];

  // Error capture
  logic  parity_err_valid_q;
  slot_t parity_err_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_err_valid_q <= 1'b0;
      parity_err_slot_q  <= '0;
    end else if (scrub_csr_parity_err) begin
      parity_err_valid_q <= 1'b1;
      parity_err_slot_q  <= scrub_csr_parity_slot;
    end
  end

  logic  ad_err_valid_q;
  slot_t ad_err_slot_q;
  logic  shadow_err_valid_q;
  slot_t shadow_err_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_err_valid_q <= 1'b0;
      ad_err_slot_q  <= '0;
    end else if (|adram_csr_corrected_q10 || |adram_csr_uncorrectable_q10) begin
      ad_err_valid_q <= 1'b1;
      ad_err_slot_q  <= adram_csr_err_slot_q10;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_err_valid_q <= 1'b0;
      shadow_err_slot_q  <= '0;
    end else if (writer_csr_shadow_err) begin
      shadow_err_valid_q <= 1'b1;
      shadow_err_slot_q  <= writer_csr_shadow_err_slot;
    end
  end

  // PER-ENTRY COUNTER ACCESS
  logic                    cnt_sel_kind_q;
  cnt_id_t                 cnt_sel_id_q;
  logic                    cnt_busy_q;
  logic                    cnt_done_q;
  logic                    cnt_error_q;
  seq_t                    cnt_boundary_q;
  logic   [ CNT_PKT_W-1:0] cnt_pkts_q;
  logic   [CNT_BYTE_W-1:0] cnt_bytes_q;
  logic                    cnt_cmd_take;
  logic                    cnt_err_valid_q;
  logic                    cnt_err_kind_q;
  cnt_id_t                 cnt_err_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_sel_kind_q <= 1'b0;
      cnt_sel_id_q   <= '0;
    end else if (wr_strobe && axil_addr_q == ADDR_CNT_SEL) begin
      cnt_sel_kind_q <= axil_wdata_q[16];
      cnt_sel_id_q   <= axil_wdata_q[CNT_ID_W-1:0];
    end
  end

  // The command is decoded from the access flops alone, without the map
  // decode behind wr_strobe, because the request leaves the unit in this
  // cycle.
  assign cnt_cmd_take = write_do && axil_wfull_q && (axil_addr_q == ADDR_CNT_CMD) &&
                        (|axil_wdata_q[2:0]) && !cnt_busy_q;

  assign csr_stats_req_valid      = cnt_cmd_take;
  assign csr_stats_req.kind       = cnt_sel_kind_q;
  assign csr_stats_req.id         = cnt_sel_id_q;
  assign csr_stats_req.clear      = axil_wdata_q[1] && !axil_wdata_q[2];
  assign csr_stats_req.clear_kind = axil_wdata_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_busy_q  <= 1'b0;
      cnt_done_q  <= 1'b0;
      cnt_error_q <= 1'b0;
    end else if (cnt_cmd_take) begin
      cnt_busy_q  <= 1'b1;
      cnt_done_q  <= 1'b0;
      cnt_error_q <= 1'b0;
    end else if (stats_csr_resp_valid) begin
      cnt_busy_q  <= 1'b0;
      cnt_done_q  <= 1'b1;
      cnt_error_q <= stats_csr_resp.error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_boundary_q <= '0;
      cnt_pkts_q     <= '0;
      cnt_bytes_q    <= '0;
    end else if (stats_csr_resp_valid) begin
      cnt_boundary_q <= stats_csr_resp.boundary;
      cnt_pkts_q     <= stats_csr_resp.pkts;
      cnt_bytes_q    <= stats_csr_resp.bytes;
    end
  end

  // Injection into the selected counter
  assign csr_stats_inject.flips  = {inject_q[6], inject_q[5] && !inject_q[6]};  // 3 acts as 2
  assign csr_stats_inject.copies = inject_q[8:7];
  assign csr_stats_inject.kind   = cnt_sel_kind_q;
  assign csr_stats_inject.id     = cnt_sel_id_q;

  // Uncorrectable counter words, the route kind kept when both pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_err_valid_q <= 1'b0;
      cnt_err_kind_q  <= 1'b0;
      cnt_err_index_q <= '0;
    end else if (|stats_csr_uncorrectable) begin
      cnt_err_valid_q <= 1'b1;
      if (stats_csr_uncorrectable[CNT_KIND_ROUTE]) begin
        cnt_err_kind_q  <= 1'(CNT_KIND_ROUTE);
        cnt_err_index_q <= stats_csr_err_index[CNT_KIND_ROUTE];
      end else begin
        cnt_err_kind_q  <= 1'(CNT_KIND_ACL);
        cnt_err_index_q <= stats_csr_err_index[CNT_KIND_ACL];
      end
    end
  end

  // HIT BITS
  // Writer operations see the bits before this cycle's lookup sets, which
  // belong to lookups that already see the operation's new state.
  localparam int FLAT_W = $clog2(NUM_ROWS);

  logic [NUM_ROWS-1:0] hit_q;
  logic [NUM_ROWS-1:0] hit_set;
  logic [NUM_ROWS-1:0] hit_clr;
  logic [NUM_ROWS-1:0] hit_merge;
  logic [  FLAT_W-1:0] hit_route_flat;
  logic [  FLAT_W-1:0] hit_acl_flat;
  logic [  FLAT_W-1:0] hit_op_dst_flat;
  logic [  FLAT_W-1:0] hit_op_src_flat;
  logic                hit_src_bit;

  function automatic logic [FLAT_W-1:0] flat_row(slot_t slot);
    return FLAT_W'({slot.bank, slot.row});
  endfunction

  assign hit_route_flat = flat_row(prio_csr_route_win_q8.slot);
  assign hit_acl_flat = flat_row(prio_csr_acl_win_q8.slot);
  assign hit_op_dst_flat = flat_row(writer_csr_hit_op.dst);
  assign hit_op_src_flat = flat_row(writer_csr_hit_op.src);
  assign hit_src_bit = hit_q[hit_op_src_flat];
  assign csr_writer_hit_bit = hit_q[hit_op_dst_flat];

  always_comb begin
    hit_set = '0;
    if (prio_csr_route_win_q8.hit) hit_set[hit_route_flat] = 1'b1;
    if (prio_csr_acl_win_q8.hit) hit_set[hit_acl_flat] = 1'b1;

    hit_clr   = '0;
    hit_merge = '0;
    case (writer_csr_hit_op.op)
      HIT_QUERY: if (writer_csr_hit_op.clear) hit_clr[hit_op_dst_flat] = 1'b1;
      HIT_MERGE: begin
        hit_clr[hit_op_src_flat]   = 1'b1;
        hit_merge[hit_op_dst_flat] = hit_src_bit;
      end
      HIT_CLEAR: hit_clr[hit_op_dst_flat] = 1'b1;
      default:   ;
    endcase
    if (wr_strobe && addr_is_hit) begin
      hit_clr[32*addr_hit_word+:32] = hit_clr[32*addr_hit_word+:32] | axil_wdata_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q <= (hit_q & ~hit_clr) | hit_merge | hit_set;
    end
  end

  // SETTLED STATE
  // These copies load only while STATUS[1] is clear. A read of BANK_MAP,
  // VALID_COUNT or TABLE_MODES must not show the map commit, slides or
  // ripples of a command in progress.
  logic                                    settled_load;
  bank_map_t                               settled_map_q;
  logic      [ NUM_BANKS-1:0][ROW_IDX_W:0] settled_count_q;
  logic      [NUM_TABLES-1:0]              settled_managed_q;
  logic      [NUM_TABLES-1:0]              settled_frozen_q;

  assign settled_load = !cmd_csr_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_map_q     <= '0;
      settled_count_q   <= '0;
      settled_managed_q <= '0;
      settled_frozen_q  <= '0;
    end else if (settled_load) begin
      settled_map_q     <= bankmap_csr_map;
      settled_count_q   <= writer_valid_count;
      settled_managed_q <= cmd_csr_table_managed;
      settled_frozen_q  <= cmd_csr_table_frozen;
    end
  end

  // READ PATH
  // Decode cycle selects within each region, select cycle picks the region.
  logic [31:0] rd_profile_q;
  logic [31:0] rd_range_q;
  logic [31:0] rd_hit_q;
  logic [31:0] rd_map_q;
  logic [31:0] rd_count_q;
  logic [31:0] rd_table_cnt_q;
  logic [NUM_TABLES-1:0][2**TABLE_CNT_W-1:0][31:0] table_cnt_words;  // reserved word reads zero
  logic [31:0] rd_misc_q;
  logic [6:0] rd_region_q;
  logic [31:0] rd_data_q;
  logic [1:0] rd_resp_q;
  logic [1:0] wr_resp_q;

  localparam int REGION_PROFILE = 0;
  localparam int REGION_RANGE = 1;
  localparam int REGION_HIT = 2;
  localparam int REGION_MAP = 3;
  localparam int REGION_COUNT = 4;
  localparam int REGION_TABLE_CNT = 5;
  localparam int REGION_MISC = 6;

  logic [31:0] misc_value;

  function automatic logic [15:0] slot_word(slot_t slot);
    return {8'(slot.bank), 8'(slot.row)};
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      table_cnt_words[t] = {32'd0, table_cnt_q[t]};
    end
  end

  localparam int MAP_SLOTS = 64;  // four entries in each of 16 words
  localparam int MAP_INDEX_W = $clog2(MAP_SLOTS / 4);

  logic            [           31:0] map_word;
  logic            [MAP_INDEX_W-1:0] map_index;
  bank_map_entry_t [  MAP_SLOTS-1:0] map_slots;  // unassigned past the last bank

  assign map_index = MAP_INDEX_W'(word_addr.word);
  assign map_slots = $bits(map_slots)'(settled_map_q);

  always_comb begin
    map_word = '0;
    for (int i = 0; i < 4; i++) begin
      map_word[8*i+7] = map_slots[{map_index, 2'(i)}].assigned;
      map_word[8*i+5+:2] = map_slots[{map_index, 2'(i)}].table_id;
      map_word[8*i+:4] = 4'(map_slots[{map_index, 2'(i)}].rank);
    end
  end

  always_comb begin
    case (axil_addr_q)
      ADDR_ID:               misc_value = ID_VALUE;
      ADDR_CONFIG:           misc_value = {8'(ROW_W), 16'(BANK_ROWS), 8'(NUM_BANKS)};
      ADDR_STATUS:           misc_value = {30'd0, cmd_csr_busy, writer_init_done};
      ADDR_SEQ:              misc_value = keybld_csr_next_seq;
      ADDR_IRQ_STATUS:       misc_value = 32'(irq_status_q);
      ADDR_IRQ_ENABLE:       misc_value = 32'(irq_enable_q);
      ADDR_ERR_INJECT:       misc_value = 32'(inject_q);
      ADDR_TABLE_MODES:      misc_value = 32'({settled_frozen_q, settled_managed_q});
      ADDR_VERSION:          misc_value = {16'd0, 8'(VERSION_MAJOR), 8'(VERSION_MINOR)};
      ADDR_SCRUB_CTRL:       misc_value = 32'(scrub_ctrl_q);
      ADDR_SCRUB_PASSES:     misc_value = event_cnt_q[CNT_SCRUB_PASS];
      ADDR_PARITY_ERR_CNT:   misc_value = event_cnt_q[CNT_PARITY_ERR];
      ADDR_PARITY_ERR_SLOT:  misc_value = {parity_err_valid_q, 15'd0, slot_word(parity_err_slot_q)};
      ADDR_AD_CORR_CNT:      misc_value = event_cnt_q[CNT_AD_CORR];
      ADDR_AD_UNCORR_CNT:    misc_value = event_cnt_q[CNT_AD_UNCORR];
      ADDR_CMD_ERR_CNT:      misc_value = event_cnt_q[CNT_CMD_ERR];
      ADDR_SHADOW_ERR_CNT:   misc_value = event_cnt_q[CNT_SHADOW_ERR];
      ADDR_AD_ERR_SLOT:      misc_value = {ad_err_valid_q, 15'd0, slot_word(ad_err_slot_q)};
      ADDR_SHADOW_ERR_SLOT:  misc_value = {shadow_err_valid_q, 15'd0, slot_word(shadow_err_slot_q)};
      ADDR_REFRESH_DROP_CNT: misc_value = event_cnt_q[CNT_REFRESH_DROP];
      ADDR_CNT_SEL:          misc_value = 32'({cnt_sel_kind_q, 4'd0, cnt_sel_id_q});
      ADDR_CNT_STATUS:       misc_value = {29'd0, cnt_error_q, cnt_done_q, cnt_busy_q};
      ADDR_CNT_BOUNDARY:     misc_value = 32'(cnt_boundary_q);
      ADDR_CNT_PKT_LO:       misc_value = cnt_pkts_q[31:0];
      ADDR_CNT_PKT_HI:       misc_value = 32'(cnt_pkts_q[CNT_PKT_W-1:32]);
      ADDR_CNT_BYTE_LO:      misc_value = cnt_bytes_q[31:0];
      ADDR_CNT_BYTE_HI:      misc_value = 32'(cnt_bytes_q[CNT_BYTE_W-1:32]);
      ADDR_CNT_ERR_CNT:      misc_value = event_cnt_q[CNT_STATS_ERR];
      ADDR_CNT_ERR_SLOT:     misc_value = {cnt_err_valid_q, 14'd0, cnt_err_kind_q, 4'd0, cnt_err_index_q};
      default:               misc_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_profile_q   <= '0;
      rd_range_q     <= '0;
      rd_hit_q       <= '0;
      rd_map_q       <= '0;
      rd_count_q     <= '0;
      rd_table_cnt_q <= '0;
      rd_misc_q      <= '0;
      rd_region_q    <= '0;
    end else if (axil_state_q == AXIL_READ_DECODE) begin
      rd_profile_q <= profile_words_q[addr_profile_index][addr_profile_word] & profile_word_mask(
          addr_profile_word
      );
      rd_range_q <= range_words_q[addr_range_index];
      rd_hit_q <= hit_q[32*addr_hit_word+:32];
      rd_map_q <= map_word;
      rd_count_q <= 32'(settled_count_q[BANK_W'(word_addr.word)]);
      rd_table_cnt_q <= table_cnt_words[table_cnt_addr.table_id][table_cnt_addr.counter];
      rd_misc_q <= misc_value;
      rd_region_q[REGION_PROFILE] <= addr_is_profile;
      rd_region_q[REGION_RANGE] <= addr_is_range;
      rd_region_q[REGION_HIT] <= addr_is_hit;
      rd_region_q[REGION_MAP] <= addr_is_map;
      rd_region_q[REGION_COUNT] <= addr_is_valid_count;
      rd_region_q[REGION_TABLE_CNT] <= addr_is_table_cnt;
      rd_region_q[REGION_MISC] <= addr_known && !addr_is_profile && !addr_is_range &&
                                  !addr_is_hit && !addr_is_map && !addr_is_valid_count &&
                                  !addr_is_table_cnt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
      rd_resp_q <= RESP_OKAY;
    end else if (axil_state_q == AXIL_READ_SELECT) begin
      rd_data_q <= ({32{rd_region_q[REGION_PROFILE]}} & rd_profile_q) |
                   ({32{rd_region_q[REGION_RANGE]}} & rd_range_q) |
                   ({32{rd_region_q[REGION_HIT]}} & rd_hit_q) |
                   ({32{rd_region_q[REGION_MAP]}} & rd_map_q) |
                   ({32{rd_region_q[REGION_COUNT]}} & rd_count_q) |
                   ({32{rd_region_q[REGION_TABLE_CNT]}} & rd_table_cnt_q) |
                   ({32{rd_region_q[REGION_MISC]}} & rd_misc_q);
      rd_resp_q <= (|rd_region_q) ? RESP_OKAY : RESP_SLVERR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_resp_q <= RESP_OKAY;
    end else if (write_do) begin
      wr_resp_q <= write_ok ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_bvalid = (axil_state_q == AXIL_WRITE_RESP);
  assign s_axil_bresp  = wr_resp_q;
  assign s_axil_rvalid = (axil_state_q == AXIL_READ_RESP);
  assign s_axil_rdata  = rd_data_q;
  assign s_axil_rresp  = rd_resp_q;

endmodule
