// Timing loop registers

`include "qph_assert.svh"

module qph_mgmt_timing
  import qph_pkg::*;
  import qph_mgmt_pkg::*;
  import qph_regs_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    // Management, clk_tx_i domain
    input  logic      clk_i,
    input  logic      rst_ni,
    input  ext_req_t  req_i,
    output reg_word_t rdata_o,

    // rx domain
    input  logic           clk_rx_i,
    input  logic           rst_rx_ni,
    input  logic           rst_rx_stats_ni,
    output timing_cfg_t    cfg_o,
    input  timing_status_t status_i
);

  localparam timing_cfg_t CFG_RESET = timing_cfg_reset(CW_PER_SB);

  timing_cfg_t cfg_q;
  timing_status_t status;
  reg_word_t rdata_q;
  logic unused_busy_cfg;
  logic unused_updated_cfg;
  logic unused_busy_status;
  logic unused_updated_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
    end else if (req_i.wr) begin
      case (req_i.addr)
        EXT_TIM_GEAR0: begin
          cfg_q.gear[0].kp <= req_i.wdata[4:0];
          cfg_q.gear[0].ki <= req_i.wdata[12:8];
        end
        EXT_TIM_GEAR1: begin
          cfg_q.gear[1].kp <= req_i.wdata[4:0];
          cfg_q.gear[1].ki <= req_i.wdata[12:8];
        end
        EXT_TIM_GEAR2: begin
          cfg_q.gear[2].kp <= req_i.wdata[4:0];
          cfg_q.gear[2].ki <= req_i.wdata[12:8];
        end
        EXT_TIM_GEAR_LENGTH:   cfg_q.gear_length <= req_i.wdata;
        EXT_TIM_DD_GAIN: begin
          cfg_q.dd_gain.kp <= req_i.wdata[4:0];
          cfg_q.dd_gain.ki <= req_i.wdata[12:8];
        end
        EXT_TIM_DD: begin
          cfg_q.dd_length     <= req_i.wdata[3:0];
          cfg_q.dd_shift      <= req_i.wdata[12:8];
          cfg_q.pilot_s1      <= req_i.wdata[14];
          cfg_q.pilot_in_data <= req_i.wdata[15];
        end
        EXT_TIM_TED_OFFSET:    cfg_q.ted_offset <= req_i.wdata[TIM_TED_W-1:0];
        EXT_TIM_LOCK_THRESH:   cfg_q.lock_thresh <= req_i.wdata[TIM_THRESH_W-1:0];
        EXT_TIM_UNLOCK_THRESH: cfg_q.unlock_thresh <= req_i.wdata[TIM_THRESH_W-1:0];
        EXT_TIM_LOCK_COUNT: begin
          cfg_q.lock_count   <= req_i.wdata[7:0];
          cfg_q.unlock_count <= req_i.wdata[15:8];
        end
        EXT_TIM_PHASE_LOAD: begin
          cfg_q.phase_offset      <= req_i.wdata[5:0];
          cfg_q.phase_load_length <= req_i.wdata[11:8];
          cfg_q.phase_load_enable <= req_i.wdata[15];
        end
        EXT_TIM_PILOT_CLIP:    cfg_q.pilot_clip <= req_i.wdata[TIM_CLIP_W-1:0];
        EXT_TIM_S1_GAIN: begin
          cfg_q.s1_gain.kp <= req_i.wdata[4:0];
          cfg_q.s1_gain.ki <= req_i.wdata[12:8];
        end
        EXT_TIM_DD_FILTER: begin
          cfg_q.dd_mean  <= req_i.wdata[3:0];
          cfg_q.dd_track <= req_i.wdata[11:8];
        end
        EXT_TIM_DD_BIAS:       cfg_q.dd_bias <= req_i.wdata[TIM_TED_W-1:0];
        EXT_TIM_DD_LIMIT:      cfg_q.dd_limit <= req_i.wdata[TIM_CLIP_W-1:0];
        default:               ;
      endcase
    end
  end

  // Read one cycle after the request, as the other register blocks do
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else begin
      if (req_i.rd) begin
        rdata_q <= '0;
        case (req_i.addr)
          EXT_TIM_GEAR0: rdata_q <= {3'd0, cfg_q.gear[0].ki, 3'd0, cfg_q.gear[0].kp};
          EXT_TIM_GEAR1: rdata_q <= {3'd0, cfg_q.gear[1].ki, 3'd0, cfg_q.gear[1].kp};
          EXT_TIM_GEAR2: rdata_q <= {3'd0, cfg_q.gear[2].ki, 3'd0, cfg_q.gear[2].kp};
          EXT_TIM_GEAR_LENGTH: rdata_q <= cfg_q.gear_length;
          EXT_TIM_DD_GAIN: rdata_q <= {3'd0, cfg_q.dd_gain.ki, 3'd0, cfg_q.dd_gain.kp};
          EXT_TIM_DD:
          rdata_q <= {
            cfg_q.pilot_in_data, cfg_q.pilot_s1, 1'd0, cfg_q.dd_shift, 4'd0, cfg_q.dd_length
          };
          EXT_TIM_LOCK_THRESH: rdata_q[TIM_THRESH_W-1:0] <= cfg_q.lock_thresh;
          EXT_TIM_UNLOCK_THRESH: rdata_q[TIM_THRESH_W-1:0] <= cfg_q.unlock_thresh;
          EXT_TIM_LOCK_COUNT: rdata_q <= {cfg_q.unlock_count, cfg_q.lock_count};
          EXT_TIM_PHASE_LOAD: begin
            rdata_q <= {
              cfg_q.phase_load_enable, 3'd0, cfg_q.phase_load_length, 2'd0, cfg_q.phase_offset
            };
          end
          EXT_TIM_STATUS: rdata_q[3:0] <= {status.dd, status.gear, status.lock};
          EXT_TIM_FREQ_LO: rdata_q <= status.freq_word[REG_WORD_W-1:0];
          EXT_TIM_FREQ_HI: rdata_q[FREQ_W-REG_WORD_W-1:0] <= status.freq_word[FREQ_W-1:REG_WORD_W];
          EXT_TIM_TED_OFFSET: rdata_q[TIM_TED_W-1:0] <= cfg_q.ted_offset;
          EXT_TIM_DD_OFFSET: rdata_q[TIM_TED_W-1:0] <= status.dd_offset;
          EXT_TIM_PILOT_CLIP: rdata_q[TIM_CLIP_W-1:0] <= cfg_q.pilot_clip;
          EXT_TIM_S1_GAIN: rdata_q <= {3'd0, cfg_q.s1_gain.ki, 3'd0, cfg_q.s1_gain.kp};
          EXT_TIM_DD_FILTER: rdata_q <= {4'd0, cfg_q.dd_track, 4'd0, cfg_q.dd_mean};
          EXT_TIM_DD_BIAS: rdata_q[TIM_TED_W-1:0] <= cfg_q.dd_bias;
          EXT_TIM_DD_LIMIT: rdata_q[TIM_CLIP_W-1:0] <= cfg_q.dd_limit;
          default: ;
        endcase
      end
    end
  end

  // Settings to the rx domain, sent again whenever the rx domain leaves reset
  qph_cdc_handshake #(
      .WIDTH      ($bits(timing_cfg_t)),
      .RESET_VALUE(CFG_RESET)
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

  // Status snapshot from the rx domain
  qph_cdc_handshake #(
      .WIDTH($bits(timing_status_t))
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

  assign rdata_o = rdata_q;

  `QPH_ASSERT_KNOWN(a_timing_rdata_known, clk_i, rst_ni, rdata_o)

endmodule
