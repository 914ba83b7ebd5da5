// Equalizer adaptation registers

`include "qph_assert.svh"

module qph_mgmt_eq_adapt
  import qph_pkg::*;
  import qph_eq_pkg::*;
  import qph_mgmt_pkg::*;
  import qph_regs_pkg::*;
(
    // Registers, clk_tx_i domain
    input  logic      clk_i,
    input  logic      rst_ni,
    input  ext_req_t  req_i,
    output reg_word_t rdata_o,

    // rx domain
    input  logic             clk_rx_i,
    input  logic             rst_rx_ni,
    input  logic             rst_rx_stats_ni,
    output eq_adapt_cfg_t    cfg_o,
    input  eq_adapt_status_t status_i
);

  localparam tap_block_t LIVE_FFE_BLOCK = EXT_EQ_LIVE_FFE_TAP[EXT_ADDR_W-1:TAP_INDEX_W];
  localparam tap_block_t LIVE_FB_BLOCK = EXT_EQ_LIVE_FB_TAP[EXT_ADDR_W-1:TAP_INDEX_W];
  localparam tap_block_t EST_BLOCK = EXT_EQ_EST_TAP[EXT_ADDR_W-1:TAP_INDEX_W];
  localparam tap_block_t OFFER_BLOCK = EXT_EQ_OFFER_TAP[EXT_ADDR_W-1:TAP_INDEX_W];

  eq_adapt_cfg_t cfg_q;
  eq_adapt_status_t status;
  tap_index_t tap;
  tap_block_t block;
  reg_word_t rdata_q;
  logic unused_busy_cfg;
  logic unused_updated_cfg;
  logic unused_busy_status;
  logic unused_updated_status;

  function automatic gear_t gear_of(reg_word_t word);
    return '{length: word[15:8], fb_shift: word[7:4], ffe_shift: word[3:0]};
  endfunction

  function automatic reg_word_t gear_word(gear_t gear);
    return {gear.length, gear.fb_shift, gear.ffe_shift};
  endfunction

  // Settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= ADAPT_CFG_RESET;
    end else if (req_i.wr) begin
      case (req_i.addr)
        EXT_EQ_ADAPT: begin
          cfg_q.freeze <= req_i.wdata[0];
          cfg_q.est_select <= req_i.wdata[1];
          cfg_q.train_lead <= req_i.wdata[7:4];
          cfg_q.est_shift <= req_i.wdata[11:8];
        end
        EXT_EQ_GEAR0: cfg_q.gears[0] <= gear_of(req_i.wdata);
        EXT_EQ_GEAR1: cfg_q.gears[1] <= gear_of(req_i.wdata);
        EXT_EQ_GEAR2: cfg_q.gears[2] <= gear_of(req_i.wdata);
        EXT_EQ_GEAR3: cfg_q.gears[3] <= gear_of(req_i.wdata);
        EXT_EQ_TRACK: cfg_q.track_shift <= req_i.wdata[3:0];
        EXT_EQ_CONV_THRESHOLD: cfg_q.conv_threshold <= req_i.wdata;
        EXT_EQ_CONV_RUN: cfg_q.conv_run <= req_i.wdata[3:0];
        default: ;
      endcase
    end
  end

  // Read the settings and the last snapshot
  assign tap   = req_i.addr[TAP_INDEX_W-1:0];
  assign block = req_i.addr[EXT_ADDR_W-1:TAP_INDEX_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (req_i.rd) begin
      rdata_q <= '0;
      case (req_i.addr)
        EXT_EQ_ADAPT: begin
          rdata_q[0] <= cfg_q.freeze;
          rdata_q[1] <= cfg_q.est_select;
          rdata_q[7:4] <= cfg_q.train_lead;
          rdata_q[11:8] <= cfg_q.est_shift;
        end
        EXT_EQ_GEAR0: rdata_q <= gear_word(cfg_q.gears[0]);
        EXT_EQ_GEAR1: rdata_q <= gear_word(cfg_q.gears[1]);
        EXT_EQ_GEAR2: rdata_q <= gear_word(cfg_q.gears[2]);
        EXT_EQ_GEAR3: rdata_q <= gear_word(cfg_q.gears[3]);
        EXT_EQ_TRACK: rdata_q[3:0] <= cfg_q.track_shift;
        EXT_EQ_CONV_THRESHOLD: rdata_q <= cfg_q.conv_threshold;
        EXT_EQ_CONV_RUN: rdata_q[3:0] <= cfg_q.conv_run;
        EXT_EQ_ADAPT_STATUS: begin
          rdata_q <= {
            status.lag,
            status.est_main_lag,
            status.est_valid,
            status.training,
            status.offer_valid,
            status.converged,
            status.gear,
            status.mode
          };
        end
        EXT_EQ_ERR_POWER: rdata_q <= status.err_power;
        default: begin
          if (block == LIVE_FFE_BLOCK) rdata_q <= status.live_ffe[tap];
          if (block == LIVE_FB_BLOCK) rdata_q[THP_TAP_W-1:0] <= status.live_fb[tap];
          if (block == EST_BLOCK) rdata_q <= status.est_taps[tap];
          if (block == OFFER_BLOCK) rdata_q[THP_TAP_W-1:0] <= status.offer_taps[tap];
        end
      endcase
    end
  end

  assign rdata_o = rdata_q;

  // Send the settings to the rx domain, again whenever it leaves reset
  qph_cdc_handshake #(
      .WIDTH      ($bits(eq_adapt_cfg_t)),
      .RESET_VALUE(ADAPT_CFG_RESET)
  ) u_cfg_cdc (
      .clk_src_i    (clk_i),
      .rst_src_ni   (rst_ni),
      .src_data_i   (cfg_q),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_cfg),
      .clk_dst_i    (clk_rx_i),
      .rst_dst_ni   (rst_rx_ni),
      .dst_data_o   (cfg_o),
      .dst_updated_o(unused_updated_cfg)
  );

  // Bring the adaptation state back as snapshots
  qph_cdc_handshake #(
      .WIDTH($bits(eq_adapt_status_t))
  ) u_status_cdc (
      .clk_src_i    (clk_rx_i),
      .rst_src_ni   (rst_rx_stats_ni),
      .src_data_i   (status_i),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_status),
      .clk_dst_i    (clk_i),
      .rst_dst_ni   (rst_ni),
      .dst_data_o   (status),
      .dst_updated_o(unused_updated_status)
  );

  `QPH_ASSERT_KNOWN(a_request_known, clk_i, rst_ni, {req_i.rd, req_i.wr})

endmodule
