// Coefficient shadows and commits

`include "qph_assert.svh"

module qph_mgmt_coef
  import qph_pkg::*;
  import qph_eq_pkg::*;
  import qph_mgmt_pkg::*;
  import qph_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Extended map access
    input  ext_req_t  req_i,
    output reg_word_t rdata_o,

    // Framer and THP, tx domain
    input  logic         rst_tx_ni,
    input  logic         blk_start_i,
    input  logic         switch_pending_i,
    input  countdown_t   countdown_i,
    input  logic         refused_i,
    output logic         thp_commit_o,
    output thp_set_num_t thp_commit_set_o,
    output logic         refused_clr_o,
    output thp_set_t     thp_taps_o,
    output thp_set_num_t restart_set_o,

    // THP load from the startup machine, tx domain
    input logic     auto_start_i,
    input logic     link_updated_i,
    input link_tx_t link_tx_i,

    // Equalizer commit and its state in the rx snapshot
    output eq_cfg_t eq_cfg_o,
    input  logic    eq_armed_i,
    input  logic    eq_live_i
);

  if (EXT_FFE_TAP[TAP_INDEX_W-1:0] != '0 || EXT_FFE_TAP_COUNT != NUM_TAPS) begin : g_ffe_check
    $error("FFE_TAP must be 16 registers on a 16-register boundary");
  end
  if (EXT_FB_TAP[TAP_INDEX_W-1:0] != '0 || EXT_FB_TAP_COUNT != NUM_TAPS) begin : g_fb_check
    $error("FB_TAP must be 16 registers on a 16-register boundary");
  end
  if (EXT_THP_TAP[TAP_INDEX_W-1:0] != '0 || EXT_THP_TAP_COUNT != NUM_TAPS) begin : g_thp_check
    $error("THP_TAP must be 16 registers on a 16-register boundary");
  end

  localparam tap_block_t FFE_BLOCK = EXT_FFE_TAP[EXT_ADDR_W-1:TAP_INDEX_W];
  localparam tap_block_t FB_BLOCK = EXT_FB_TAP[EXT_ADDR_W-1:TAP_INDEX_W];
  localparam tap_block_t THP_BLOCK = EXT_THP_TAP[EXT_ADDR_W-1:TAP_INDEX_W];

  tap_index_t tap;
  tap_block_t block;
  logic ffe_commit;
  logic thp_commit;
  logic mdio_commit;
  logic mdio_refused;
  logic link_commit;
  logic link_wait;
  logic link_busy;
  logic link_valid_q;
  thp_set_num_t link_seq_q;
  thp_set_num_t link_done_q;
  thp_set_num_t link_try_seq_q;
  logic link_check_q;

  ffe_set_t ffe_q;
  main_delay_t main_delay_q;
  set_num_t partner_set_q;
  thp_set_t fb_q;
  thp_set_t thp_q;
  set_num_t thp_set_q;
  eq_cfg_t eq_cfg_q;

  logic commit_q;
  logic check_q;
  logic skip_q;
  logic check_skip_q;
  logic tx_reset_q;
  logic accepted;
  thp_set_t stage_q;
  set_num_t stage_set_q;
  logic due_q;
  thp_set_t taps_q;
  set_num_t taps_set_q;
  countdown_t countdown_prev_q;
  logic switch_seen;
  thp_set_t live_q;
  set_num_t live_set_q;
  set_num_t last_set_q;
  logic refused_q;
  reg_word_t rdata_q;

  assign tap = req_i.addr[TAP_INDEX_W-1:0];
  assign block = req_i.addr[EXT_ADDR_W-1:TAP_INDEX_W];
  assign ffe_commit = req_i.wr && req_i.addr == EXT_FFE_COMMIT && req_i.wdata[1:0] != '0;
  assign mdio_commit = req_i.wr && req_i.addr == EXT_THP_COMMIT && req_i.wdata[0];

  // The startup machine owns THP while it runs, so a management commit is
  // then refused without reaching the framer
  assign mdio_refused = mdio_commit && auto_start_i;

  // Commit each set that the startup machine loads, once per load number. A
  // load that meets a pending switch or a tx reset waits until the framer is
  // free, because the partner's fallback waits for exactly this set. A word
  // sent again after a tx reset carries a number already taken.
  assign link_wait = link_valid_q && link_seq_q != link_done_q;
  assign link_busy = commit_q || check_q || due_q || switch_pending_i || tx_reset_q;
  assign link_commit = link_wait && !link_busy;
  assign thp_commit = (mdio_commit && !auto_start_i) || link_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q   <= 1'b0;
      link_seq_q     <= '0;
      link_done_q    <= '0;
      link_try_seq_q <= '0;
      link_check_q   <= 1'b0;
    end else begin
      if (link_updated_i) begin
        link_valid_q <= link_tx_i.load_valid;
        link_seq_q   <= link_tx_i.load_seq;
      end
      if (link_commit) begin
        link_check_q   <= 1'b1;
        link_try_seq_q <= link_seq_q;
      end else if (check_q) begin
        link_check_q <= 1'b0;
      end
      if (link_updated_i && !link_tx_i.load_valid) begin
        link_done_q <= link_tx_i.load_seq;
      end else if (check_q && link_check_q && accepted) begin
        link_done_q <= link_try_seq_q;
      end
    end
  end

  // Shadow registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_q         <= '0;
      main_delay_q  <= '0;
      partner_set_q <= '0;
      fb_q          <= '0;
      thp_q         <= '0;
      thp_set_q     <= '0;
    end else if (req_i.wr) begin
      if (block == FFE_BLOCK) ffe_q[tap] <= ffe_tap_t'(req_i.wdata);
      if (block == FB_BLOCK) fb_q[tap] <= thp_tap_t'(req_i.wdata[THP_TAP_W-1:0]);
      if (block == THP_BLOCK) thp_q[tap] <= thp_tap_t'(req_i.wdata[THP_TAP_W-1:0]);
      if (req_i.addr == EXT_FFE_MAIN_DELAY) main_delay_q <= req_i.wdata[MAIN_DELAY_W-1:0];
      if (req_i.addr == EXT_FFE_PARTNER_SET) partner_set_q <= req_i.wdata[SET_NUM_W-1:0];
      if (req_i.addr == EXT_THP_SET) thp_set_q <= req_i.wdata[SET_NUM_W-1:0];
    end
  end

  // Copy the FFE and feedback shadows into a numbered commit. Number 0 means
  // no commit since the management reset, so the count skips it on a wrap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_cfg_q <= '0;
    end else if (ffe_commit) begin
      eq_cfg_q.commit_seq  <= (eq_cfg_q.commit_seq == '1) ? commit_seq_t'(1) :
          eq_cfg_q.commit_seq + 1'b1;
      eq_cfg_q.apply_now <= req_i.wdata[1];
      eq_cfg_q.partner_set <= partner_set_q;
      eq_cfg_q.fb_taps <= fb_q;
      eq_cfg_q.main_delay <= main_delay_q;
      eq_cfg_q.ffe_taps <= ffe_q;
    end
  end

  // Send a THP commit to the framer and read its verdict a cycle later. The
  // framer clears its refused flag with each commit, so the flag belongs to
  // this commit alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q     <= 1'b0;
      check_q      <= 1'b0;
      skip_q       <= 1'b0;
      check_skip_q <= 1'b0;
    end else begin
      commit_q     <= thp_commit;
      skip_q       <= due_q;
      check_q      <= commit_q;
      check_skip_q <= skip_q;
    end
  end

  // Copy the THP shadows at the commit. While an accepted copy waits for its
  // block start the framer refuses every commit, so that copy is kept. The
  // copy has no reset, because it must survive a management reset while its
  // switch is pending, and a commit may be taken as the tx reset ends.
  always_ff @(posedge clk_i) begin
    if (link_commit) begin
      stage_q     <= link_tx_i.load_taps;
      stage_set_q <= link_tx_i.load_set;
    end else if (thp_commit && !due_q) begin
      stage_q     <= thp_q;
      stage_set_q <= thp_set_q;
    end
  end

  // Hold the tx reset in a flop of its own
  // The synchronized tx reset fans out to thousands of reset pins and is
  // buffered only at placement, so it must not reach a data pin here. The flop
  // is set at once and cleared by the first clock edge after the release.
  always_ff @(posedge clk_i or negedge rst_tx_ni) begin
    if (!rst_tx_ni) tx_reset_q <= 1'b1;
    else tx_reset_q <= 1'b0;
  end

  assign accepted = check_q && !refused_i && !tx_reset_q;

  // Hand an accepted set to THP at the next block start. A switch that went
  // live at the block start of the commit itself loads its taps later in that
  // block, so the taps must not change before the following block start. This
  // state belongs to the tx datapath, so a management reset leaves a pending
  // switch intact.
  always_ff @(posedge clk_i or negedge rst_tx_ni) begin
    if (!rst_tx_ni) begin
      due_q <= 1'b0;
    end else if (accepted) begin
      due_q <= 1'b1;
    end else if (due_q && blk_start_i) begin
      due_q <= 1'b0;
    end
  end

  // Offer the live set again while the tx domain is in reset, because a tx
  // reset drops a pending switch and the partner still runs the live set.
  // The reload also takes the first edge after the release, where no switch
  // can be due yet.
  always_ff @(posedge clk_i) begin
    if (tx_reset_q) begin
      taps_q     <= live_q;
      taps_set_q <= live_set_q;
    end else if (due_q && blk_start_i) begin
      taps_q     <= stage_q;
      taps_set_q <= stage_set_q;
    end
  end

  // Note the set that goes live where a countdown ends
  always_ff @(posedge clk_i or negedge rst_tx_ni) begin
    if (!rst_tx_ni) countdown_prev_q <= '0;
    else countdown_prev_q <= countdown_i;
  end

  assign switch_seen = blk_start_i && countdown_prev_q == countdown_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      live_set_q <= '0;
    end else if (switch_seen) begin
      live_q     <= taps_q;
      live_set_q <= taps_set_q;
    end
  end

  // Outcome of the last commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_set_q <= '0;
      refused_q  <= 1'b0;
    end else begin
      if (check_q) begin
        refused_q <= !accepted;
        if (accepted) last_set_q <= stage_set_q;
      end
      if (mdio_refused) begin
        refused_q <= 1'b1;
      end
    end
  end

  // Read back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (req_i.rd) begin
      rdata_q <= '0;
      if (block == FFE_BLOCK) rdata_q <= ffe_q[tap];
      if (block == FB_BLOCK) rdata_q[THP_TAP_W-1:0] <= fb_q[tap];
      if (block == THP_BLOCK) rdata_q[THP_TAP_W-1:0] <= thp_q[tap];
      case (req_i.addr)
        EXT_FFE_MAIN_DELAY: rdata_q[MAIN_DELAY_W-1:0] <= main_delay_q;
        EXT_FFE_PARTNER_SET: rdata_q[SET_NUM_W-1:0] <= partner_set_q;
        EXT_FFE_COMMIT: begin
          rdata_q[4]    <= eq_armed_i;
          rdata_q[5]    <= eq_live_i;
          rdata_q[15:8] <= eq_cfg_q.commit_seq;
        end
        EXT_THP_SET: rdata_q[SET_NUM_W-1:0] <= thp_set_q;
        EXT_THP_COMMIT: begin
          rdata_q[1]   <= switch_pending_i || due_q;
          rdata_q[2]   <= refused_q;
          rdata_q[7:4] <= last_set_q;
        end
        default: ;
      endcase
    end
  end

  assign rdata_o = rdata_q;
  assign thp_commit_o = commit_q;
  assign thp_commit_set_o = stage_set_q;
  assign refused_clr_o = commit_q;
  assign thp_taps_o = taps_q;
  assign restart_set_o = live_set_q;
  assign eq_cfg_o = eq_cfg_q;

  `QPH_ASSERT(a_skipped_commit_refused, clk_i, rst_ni,
              !(check_q && check_skip_q) || refused_i || tx_reset_q)
  `QPH_ASSERT_NEVER(a_commit_while_checking, clk_i, rst_ni, thp_commit && (commit_q || check_q))
  `QPH_ASSERT_NEVER(a_link_commit_while_due, clk_i, rst_ni, link_commit && due_q)
  `QPH_ASSERT_NEVER(a_seq_zero_after_commit, clk_i, rst_ni, $past(ffe_commit)
                    && eq_cfg_q.commit_seq == '0)

endmodule
