// Management register file

`include "qph_assert.svh"

module qph_regfile
  import qph_pkg::*;
  import qph_mgmt_pkg::*;
  import qph_regs_pkg::*;
#(
    parameter logic [31:0] PHY_ID = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // MDIO frame engine
    input  mdio_req_t req_i,
    output logic      rsp_valid_o,
    output reg_word_t rsp_data_o,

    // Settings and software reset
    output settings_t settings_o,
    output logic      sw_reset_o,

    // Register blocks of the extended map, each answering one cycle after
    // the request
    output ext_req_t  coef_req_o,
    input  reg_word_t coef_rdata_i,
    input  reg_word_t adapt_rdata_i,
    input  reg_word_t timing_rdata_i,
    input  reg_word_t stats_rdata_i,

    // Status and counters
    input tx_status_t tx_status_i,
    input rx_status_t rx_status_i,
    input counters_t  counters_i
);

  localparam int unsigned SW_RESET_W = $clog2(SW_RESET_CYCLES + 1);

  // Address ranges of the extended map, one per register block. Addresses
  // outside every range and unlisted addresses inside one read 0.
  localparam int unsigned RANGES = 9;
  localparam ext_range_t RANGE_TABLE[RANGES] = '{
      '{first: EXT_MODE, last: EXT_FFE_TAP - 16'd1, target: TGT_SETTINGS},
      '{first: EXT_FFE_TAP, last: EXT_HDR_FAIL_LO - 16'd1, target: TGT_COEF},
      '{first: EXT_HDR_FAIL_LO, last: EXT_STAT_TX_FRAMES_LO - 16'd1, target: TGT_COUNTERS},
      '{first: EXT_STAT_TX_FRAMES_LO, last: EXT_LINK_STATUS - 16'd1, target: TGT_STATS},
      '{first: EXT_LINK_STATUS, last: EXT_EQ_ADAPT - 16'd1, target: TGT_STATUS},
      '{first: EXT_EQ_ADAPT, last: EXT_TIM_GEAR0 - 16'd1, target: TGT_ADAPT},
      '{first: EXT_TIM_GEAR0, last: EXT_LINK_CTRL - 16'd1, target: TGT_TIMING},
      '{first: EXT_LINK_CTRL, last: EXT_STATS_CONTROL - 16'd1, target: TGT_LINK},
      '{first: EXT_STATS_CONTROL, last: 16'h05FF, target: TGT_STATS}
  };

  settings_t settings_q;
  reg_word_t freq_lo_q;
  logic sw_reset_q;
  logic [SW_RESET_W-1:0] sw_count_q;
  logic link_ll_q;
  logic [LINK_DROPS_W-1:0] drops_seen_q;
  ext_addr_t ind_addr_q;
  tx_fill_t tx_fill_q;

  logic window;
  logic status_read;
  logic link_drop;
  reg_word_t c22_rdata;
  reg_word_t c22_rdata_q;
  logic c22_sel_q;
  logic c22_sel2_q;
  ext_req_t ext_q;
  logic [READ_LAT-1:0] rd_pipe_q;

  reg_word_t settings_rdata;
  reg_word_t status_rdata;
  reg_word_t link_rdata;
  reg_word_t local_rdata_q;
  ext_target_e target;
  ext_target_e target_q;
  logic counter_hit;
  counter_e counter_idx;
  logic counter_high;
  logic counter_sel_q;
  counter_e counter_idx_q;
  logic counter_high_q;
  count_t counter_q;
  reg_word_t [NUM_COUNTERS-1:0] high_latch_q;
  reg_word_t counter_rdata;
  reg_word_t rsp_q;

  // Clause 22 registers
  assign window = req_i.addr == C22_IND_DATA || req_i.addr == C22_IND_DATA_INC;
  assign status_read = req_i.rd && req_i.addr == C22_STATUS;

  always_comb begin
    c22_rdata = '0;
    case (req_i.addr)
      C22_CONTROL: c22_rdata = {sw_reset_q, 6'b000000, 1'b1, 1'b0, 1'b1, 6'b000000};
      C22_STATUS: c22_rdata = {13'd0, link_ll_q, 2'b01};
      C22_PHY_ID1: c22_rdata = PHY_ID[31:16];
      C22_PHY_ID2: c22_rdata = PHY_ID[15:0];
      C22_IND_ADDR: c22_rdata = ind_addr_q;
      default: c22_rdata = '0;
    endcase
  end

  // Hold the software reset request for SW_RESET_CYCLES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_reset_q <= 1'b0;
      sw_count_q <= '0;
    end else if (req_i.wr && req_i.addr == C22_CONTROL && req_i.wdata[15]) begin
      sw_reset_q <= 1'b1;
      sw_count_q <= SW_RESET_W'(SW_RESET_CYCLES - 1);
    end else if (sw_count_q != '0) begin
      sw_count_q <= sw_count_q - 1'b1;
    end else begin
      sw_reset_q <= 1'b0;
    end
  end

  // Latch a link drop until the status register is read. A drop that the rx
  // side saw between two snapshots shows as a change of its drop count.
  assign link_drop = rx_status_i.link_drops != drops_seen_q || !rx_status_i.link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_ll_q    <= 1'b0;
      drops_seen_q <= '0;
    end else begin
      drops_seen_q <= rx_status_i.link_drops;
      if (link_drop) link_ll_q <= 1'b0;
      else if (status_read) link_ll_q <= 1'b1;
    end
  end

  // Step the indirect address after each access through the incrementing window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_addr_q <= '0;
    end else if (req_i.wr && req_i.addr == C22_IND_ADDR) begin
      ind_addr_q <= req_i.wdata;
    end else if ((req_i.rd || req_i.wr) && req_i.addr == C22_IND_DATA_INC) begin
      ind_addr_q <= ind_addr_q + 1'b1;
    end
  end

  // Pass window accesses to the extended map one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_q       <= '0;
      c22_rdata_q <= '0;
      c22_sel_q   <= 1'b0;
      rd_pipe_q   <= '0;
    end else begin
      ext_q.rd  <= req_i.rd && window;
      ext_q.wr  <= req_i.wr && window;
      c22_sel_q <= req_i.rd && !window;
      rd_pipe_q <= {rd_pipe_q[READ_LAT-2:0], req_i.rd};
      if (req_i.rd || req_i.wr) begin
        ext_q.addr  <= ind_addr_q;
        ext_q.wdata <= req_i.wdata;
      end
      if (req_i.rd) c22_rdata_q <= c22_rdata;
    end
  end

  // Settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= SETTINGS_RESET;
      freq_lo_q  <= SETTINGS_RESET.rx.freq_word[15:0];
    end else if (ext_q.wr) begin
      case (ext_q.addr)
        EXT_MODE: begin
          settings_q.rx.force_data <= ext_q.wdata[0];
          settings_q.rx.loop_hold  <= ext_q.wdata[1];
          settings_q.rx.agc_hold   <= ext_q.wdata[2];
          settings_q.test_mode     <= test_mode_e'(ext_q.wdata[6:4]);
          settings_q.countdown_len <= ext_q.wdata[11:8];
        end
        EXT_FREQ_LO:           freq_lo_q <= ext_q.wdata;
        EXT_FREQ_HI:           settings_q.rx.freq_word <= {ext_q.wdata[7:0], freq_lo_q};
        EXT_GAIN:              settings_q.rx.gain <= ext_q.wdata[GAIN_W-1:0];
        EXT_PILOT_AMP:         settings_q.rx.pilot_amp <= ext_q.wdata[AMP_W-1:0];
        EXT_HDR_AMP:           settings_q.rx.hdr_amp <= ext_q.wdata[AMP_W-1:0];
        EXT_DATA_SCALE:        settings_q.data_scale <= ext_q.wdata[SCALE_W-1:0];
        EXT_RELINK: begin
          settings_q.rx.s1_miss_limit  <= ext_q.wdata[3:0];
          settings_q.rx.hdr_fail_limit <= ext_q.wdata[7:4];
          settings_q.rx.fail_blocks    <= ext_q.wdata[11:8];
        end
        EXT_LINK_UP_RUN:       settings_q.rx.link_up_run <= ext_q.wdata[7:0];
        EXT_QUALITY_THRESHOLD: settings_q.rx.quality_threshold <= ext_q.wdata[7:0];
        EXT_ACQ_THRESHOLD:     settings_q.rx.acq_threshold <= ext_q.wdata[7:0];
        EXT_AGC_TARGET:        settings_q.rx.agc_target <= ext_q.wdata[7:0];
        EXT_MAIN_LAG:          settings_q.rx.main_lag <= ext_q.wdata[3:0];
        EXT_LINK_CTRL: begin
          settings_q.rx.auto_start      <= ext_q.wdata[0];
          settings_q.rx.fallback_enable <= ext_q.wdata[1];
        end
        EXT_TRAIN_TIMEOUT:     settings_q.rx.train_timeout <= ext_q.wdata[7:0];
        EXT_OFFER_TIMEOUT:     settings_q.rx.offer_timeout <= ext_q.wdata[7:0];
        EXT_DATA_TIMEOUT:      settings_q.rx.data_timeout <= ext_q.wdata[7:0];
        default:               ;
      endcase
    end
  end

  always_comb begin
    settings_rdata = '0;
    case (ext_q.addr)
      EXT_MODE: begin
        settings_rdata[0]    = settings_q.rx.force_data;
        settings_rdata[1]    = settings_q.rx.loop_hold;
        settings_rdata[2]    = settings_q.rx.agc_hold;
        settings_rdata[6:4]  = settings_q.test_mode;
        settings_rdata[11:8] = settings_q.countdown_len;
      end
      EXT_FREQ_LO: settings_rdata = freq_lo_q;
      EXT_FREQ_HI: settings_rdata[7:0] = settings_q.rx.freq_word[23:16];
      EXT_GAIN: settings_rdata[GAIN_W-1:0] = settings_q.rx.gain;
      EXT_PILOT_AMP: settings_rdata[AMP_W-1:0] = settings_q.rx.pilot_amp;
      EXT_HDR_AMP: settings_rdata[AMP_W-1:0] = settings_q.rx.hdr_amp;
      EXT_DATA_SCALE: settings_rdata[SCALE_W-1:0] = settings_q.data_scale;
      EXT_RELINK:
      settings_rdata[11:0] = {
        settings_q.rx.fail_blocks, settings_q.rx.hdr_fail_limit, settings_q.rx.s1_miss_limit
      };
      EXT_LINK_UP_RUN: settings_rdata[7:0] = settings_q.rx.link_up_run;
      EXT_QUALITY_THRESHOLD: settings_rdata[7:0] = settings_q.rx.quality_threshold;
      EXT_ACQ_THRESHOLD: settings_rdata[7:0] = settings_q.rx.acq_threshold;
      EXT_AGC_TARGET: settings_rdata[7:0] = settings_q.rx.agc_target;
      EXT_MAIN_LAG: settings_rdata[3:0] = settings_q.rx.main_lag;
      default: settings_rdata = '0;
    endcase
  end

  // Startup machine settings and status
  always_comb begin
    link_rdata = '0;
    case (ext_q.addr)
      EXT_LINK_CTRL: link_rdata[1:0] = {settings_q.rx.fallback_enable, settings_q.rx.auto_start};
      EXT_TRAIN_TIMEOUT: link_rdata[7:0] = settings_q.rx.train_timeout;
      EXT_OFFER_TIMEOUT: link_rdata[7:0] = settings_q.rx.offer_timeout;
      EXT_DATA_TIMEOUT: link_rdata[7:0] = settings_q.rx.data_timeout;
      EXT_RELINK_COUNT: link_rdata = rx_status_i.relink_count;
      EXT_FALLBACK_COUNT: link_rdata = rx_status_i.fallback_count;
      EXT_LINK_MONITOR: begin
        link_rdata[7:0]  = rx_status_i.link_quality;
        link_rdata[10:8] = rx_status_i.relink_cause;
        link_rdata[11]   = rx_status_i.fallback;
      end
      default: link_rdata = '0;
    endcase
  end

  // Keep the last fill sample of the client FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tx_fill_q <= '0;
    else if (tx_status_i.fill_valid) tx_fill_q <= tx_status_i.fill;
  end

  always_comb begin
    status_rdata = '0;
    case (ext_q.addr)
      EXT_LINK_STATUS: begin
        status_rdata[2:0]  = rx_status_i.link_state;
        status_rdata[3]    = rx_status_i.link_up;
        status_rdata[4]    = rx_status_i.locked;
        status_rdata[5]    = rx_status_i.phase_locked;
        status_rdata[6]    = rx_status_i.rx_up;
        status_rdata[7]    = rx_status_i.partner_rx_up;
        status_rdata[10:8] = rx_status_i.partner_state;
      end
      EXT_PARTNER_SETS: begin
        status_rdata[3:0] = rx_status_i.partner_tx_set;
        status_rdata[7:4] = rx_status_i.partner_next_set;
        status_rdata[8]   = rx_status_i.partner_switch_pending;
      end
      EXT_EQ_STATUS: begin
        status_rdata[7:0] = rx_status_i.eq_active_seq;
        status_rdata[8]   = rx_status_i.eq_armed;
        status_rdata[9]   = rx_status_i.eq_live;
      end
      EXT_TX_STATUS: begin
        status_rdata[3:0] = tx_status_i.tx_set;
        status_rdata[7:4] = tx_status_i.countdown;
        status_rdata[8]   = tx_status_i.switch_pending;
      end
      EXT_TX_BLOCK_COUNT: status_rdata = tx_status_i.blk_count;
      EXT_TX_FILL: status_rdata[$bits(tx_fill_t)-1:0] = tx_fill_q;
      EXT_EBUF_FILL: status_rdata[$bits(ebuf_fill_t)-1:0] = rx_status_i.ebuf_fill;
      default: status_rdata = '0;
    endcase
  end

  // Find the counter of an address and its half
  always_comb begin
    counter_hit  = 1'b1;
    counter_idx  = CNT_HDR_FAIL;
    counter_high = 1'b0;
    case (ext_q.addr)
      EXT_HDR_FAIL_LO: counter_idx = CNT_HDR_FAIL;
      EXT_HDR_GOOD_LO: counter_idx = CNT_HDR_GOOD;
      EXT_HDR_CORRECTED_LO: counter_idx = CNT_HDR_CORRECTED;
      EXT_CW_FAIL_LO: counter_idx = CNT_CW_FAIL;
      EXT_CW_CORRECTED_LO: counter_idx = CNT_CW_CORRECTED;
      EXT_BLK_ERR_LO: counter_idx = CNT_BLK_ERR;
      EXT_PHASE_MISMATCH_LO: counter_idx = CNT_PHASE_MISMATCH;
      EXT_FRAME_DROP_LO: counter_idx = CNT_FRAME_DROP;
      EXT_CLIENT_FRAME_CUT_LO: counter_idx = CNT_CLIENT_FRAME_CUT;
      EXT_TX_FRAME_CUT_LO: counter_idx = CNT_TX_FRAME_CUT;
      EXT_TX_IDLE_INSERT_LO: counter_idx = CNT_TX_IDLE_INSERT;
      EXT_TX_IDLE_DELETE_LO: counter_idx = CNT_TX_IDLE_DELETE;
      EXT_RX_IDLE_INSERT_LO: counter_idx = CNT_RX_IDLE_INSERT;
      EXT_RX_IDLE_DELETE_LO: counter_idx = CNT_RX_IDLE_DELETE;
      EXT_EBUF_BAD_FRAME_LO: counter_idx = CNT_EBUF_BAD_FRAME;
      EXT_HDR_FAIL_HI: {counter_idx, counter_high} = {CNT_HDR_FAIL, 1'b1};
      EXT_HDR_GOOD_HI: {counter_idx, counter_high} = {CNT_HDR_GOOD, 1'b1};
      EXT_HDR_CORRECTED_HI: {counter_idx, counter_high} = {CNT_HDR_CORRECTED, 1'b1};
      EXT_CW_FAIL_HI: {counter_idx, counter_high} = {CNT_CW_FAIL, 1'b1};
      EXT_CW_CORRECTED_HI: {counter_idx, counter_high} = {CNT_CW_CORRECTED, 1'b1};
      EXT_BLK_ERR_HI: {counter_idx, counter_high} = {CNT_BLK_ERR, 1'b1};
      EXT_PHASE_MISMATCH_HI: {counter_idx, counter_high} = {CNT_PHASE_MISMATCH, 1'b1};
      EXT_FRAME_DROP_HI: {counter_idx, counter_high} = {CNT_FRAME_DROP, 1'b1};
      EXT_CLIENT_FRAME_CUT_HI: {counter_idx, counter_high} = {CNT_CLIENT_FRAME_CUT, 1'b1};
      EXT_TX_FRAME_CUT_HI: {counter_idx, counter_high} = {CNT_TX_FRAME_CUT, 1'b1};
      EXT_TX_IDLE_INSERT_HI: {counter_idx, counter_high} = {CNT_TX_IDLE_INSERT, 1'b1};
      EXT_TX_IDLE_DELETE_HI: {counter_idx, counter_high} = {CNT_TX_IDLE_DELETE, 1'b1};
      EXT_RX_IDLE_INSERT_HI: {counter_idx, counter_high} = {CNT_RX_IDLE_INSERT, 1'b1};
      EXT_RX_IDLE_DELETE_HI: {counter_idx, counter_high} = {CNT_RX_IDLE_DELETE, 1'b1};
      EXT_EBUF_BAD_FRAME_HI: {counter_idx, counter_high} = {CNT_EBUF_BAD_FRAME, 1'b1};
      default: counter_hit = 1'b0;
    endcase
  end

  // Find the register block of the extended address
  always_comb begin
    target = TGT_NONE;
    for (int i = 0; i < RANGES; i++) begin
      if (ext_q.addr >= RANGE_TABLE[i].first && ext_q.addr <= RANGE_TABLE[i].last) begin
        target = RANGE_TABLE[i].target;
      end
    end
  end

  // Take the whole 32-bit value in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_rdata_q  <= '0;
      target_q       <= TGT_NONE;
      counter_sel_q  <= 1'b0;
      counter_idx_q  <= CNT_HDR_FAIL;
      counter_high_q <= 1'b0;
      counter_q      <= '0;
      c22_sel2_q     <= 1'b0;
    end else begin
      c22_sel2_q <= c22_sel_q;
      target_q <= ext_q.rd ? target : TGT_NONE;
      counter_sel_q <= ext_q.rd && target == TGT_COUNTERS && counter_hit;
      if (ext_q.rd) begin
        local_rdata_q  <= target == TGT_SETTINGS ? settings_rdata :
            target == TGT_STATUS ? status_rdata :
            target == TGT_LINK ? link_rdata : '0;
        counter_idx_q <= counter_idx;
        counter_high_q <= counter_high;
        counter_q <= counters_i[counter_idx];
      end
    end
  end

  // Reading the low half latches the high half of the same value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_latch_q <= '0;
    end else if (counter_sel_q && !counter_high_q) begin
      high_latch_q[counter_idx_q] <= counter_q[31:16];
    end
  end

  assign counter_rdata = counter_high_q ? high_latch_q[counter_idx_q] : counter_q[15:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (rd_pipe_q[READ_LAT-2]) begin
      if (c22_sel2_q) begin
        rsp_q <= c22_rdata_q;
      end else begin
        case (target_q)
          TGT_SETTINGS, TGT_STATUS, TGT_LINK: rsp_q <= local_rdata_q;
          TGT_COEF: rsp_q <= coef_rdata_i;
          TGT_ADAPT: rsp_q <= adapt_rdata_i;
          TGT_TIMING: rsp_q <= timing_rdata_i;
          TGT_STATS: rsp_q <= stats_rdata_i;
          TGT_COUNTERS: rsp_q <= counter_sel_q ? counter_rdata : '0;
          default: rsp_q <= '0;
        endcase
      end
    end
  end

  assign rsp_valid_o = rd_pipe_q[READ_LAT-1];
  assign rsp_data_o  = rsp_q;
  assign settings_o  = settings_q;
  assign sw_reset_o  = sw_reset_q;
  assign coef_req_o  = ext_q;

  `QPH_ASSERT_NEVER(a_access_overlap, clk_i, rst_ni, (req_i.rd || req_i.wr) && (rd_pipe_q != '0))
  `QPH_ASSERT_NEVER(a_one_source, clk_i, rst_ni, c22_sel2_q && target_q != TGT_NONE)
  `QPH_ASSERT_KNOWN(a_request_known, clk_i, rst_ni, {req_i.rd, req_i.wr})

endmodule
