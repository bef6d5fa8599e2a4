// Next place of a sector after one recovery event.
module ilc_rcv_step
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
(
    input logic i_clk,   // assertions only
    input logic i_rst_n,

    // EVENT
    input logic          i_valid,       // assertions only
    input event_e        i_kind,
    input logic          i_zero,
    input rkind_e        i_rkind,
    input logic          i_ok,
    input logic    [7:0] i_bits,
    input status_e       i_status,
    input logic          i_chase_on,
    input logic          i_join,        // XOR_EN, grouped die and XOR_SHARE on
    input mdn_e          i_mdn,

    // SECTOR
    /* verilator lint_off UNUSEDSIGNAL */
    input sect_ctx_t                i_ctx,    // row, ptype and sector unused
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_disc,
    input logic                     i_holds,
    input step_e                    i_step,
    input logic      [ROWSEL_W-1:0] i_row,
    input logic                     i_dbl,
    input logic                     i_mbx,

    // OUTCOME
    output logic                     o_push,
    output logic      [  LIST_W-1:0] o_list,
    output logic                     o_end,
    output sect_end_t                o_send,
    output rstate_e                  o_state,
    output logic                     o_mark,
    output logic                     o_release,
    output logic                     o_step_we,
    output step_e                    o_step,
    output logic                     o_row_we,
    output logic      [ROWSEL_W-1:0] o_row,
    output logic                     o_soft_set,
    output logic                     o_rec_rcv,
    output logic                     o_rec_xor,
    output logic      [         7:0] o_bits,
    output logic                     o_mev,
    output mev_e                     o_mev_kind,
    output logic                     o_mbx_we,
    output logic                     o_mbx
);

  logic scrub;
  logic retry_ok;
  logic soft_ok;
  logic chase_ok;
  logic mbx_ok;

  assign scrub = (i_ctx.mode.kind == KIND_SCRUB);

  // Next step after a failed decode of a normal read.
  assign retry_ok = (i_step != STEP_CENTRE) && ({1'b0, i_row} + 1'b1 <= {1'b0, i_ctx.mode.retries});
  assign soft_ok = (i_step != STEP_CENTRE) && (i_ctx.mode.soft_base != '0);
  assign chase_ok = (i_step == STEP_CENTRE) && (i_ctx.mode.chase_l != '0) && i_chase_on;
  assign mbx_ok = i_ctx.mode.mbx_en && (i_ctx.mode.soft_base != '0);

  always_comb begin
    logic to_writer;
    logic ending;
    logic failed;
    logic to_mbx;
    logic fill;
    logic mbx_keep;
    logic to_xor;

    to_writer = 1'b0;
    ending = 1'b0;
    failed = 1'b0;
    to_mbx = 1'b0;
    fill = 1'b0;
    mbx_keep = 1'b0;
    to_xor = 1'b0;
    o_mev = 1'b0;
    o_mev_kind = MEV_RELEASE;
    o_mbx_we = 1'b0;
    o_mbx = 1'b0;
    o_push = 1'b0;
    o_list = LIST_W'(LIST_DEC) + LIST_W'(i_ctx.queue);
    o_mark = 1'b0;
    o_step_we = 1'b0;
    o_step = STEP_HARD;
    o_row_we = 1'b0;
    o_row = '0;
    o_soft_set = 1'b0;
    o_rec_rcv = 1'b0;
    o_rec_xor = 1'b0;
    o_bits = '0;
    o_send.job = i_ctx.job;
    o_send.rel = i_ctx.rel;
    o_send.status = ST_OK;
    o_send.meta_dbl = i_dbl;
    o_send.recovered = 1'b0;
    o_send.rebuilt = 1'b0;
    o_send.bits = '0;

    case (i_kind)
      EV_RES: begin
        o_step_we = 1'b1;
        case (i_rkind)
          RK_RETRY:  o_step = STEP_RETRY;
          RK_CENTRE: o_step = STEP_CENTRE;
          default: begin
            o_step   = STEP_HARD;
            o_row_we = 1'b1;
          end
        endcase
        if (i_disc) begin
          ending = 1'b1;
          o_send.status = ST_ABORTED;
        end else if (i_zero && i_rkind == RK_NORMAL) begin
          ending = 1'b1;
        end else if (i_zero) begin
          to_writer = 1'b1;
          o_rec_rcv = 1'b1;
        end else if (i_mbx) begin
          fill = 1'b1;
        end else begin
          o_push = 1'b1;
        end
      end

      EV_DEC: begin
        if (i_disc) begin
          ending = 1'b1;
          o_send.status = ST_ABORTED;
        end else if (i_ok && scrub) begin
          ending = 1'b1;
          o_send.bits = i_bits;
        end else if (i_ok) begin
          to_writer = 1'b1;
          o_rec_rcv = (i_step != STEP_HARD);
          o_bits = i_bits;
        end else if (scrub) begin
          ending = 1'b1;
          o_send.status = ST_UNCORRECTABLE;
        end else begin
          failed = 1'b1;
        end
      end

      EV_SOFT: begin
        o_push = 1'b1;
        o_list = die_list(i_ctx.chan, i_ctx.die);
        o_soft_set = 1'b1;
      end

      EV_CHASE: begin
        if (i_disc) begin
          ending = 1'b1;
          o_send.status = ST_ABORTED;
        end else if (i_ok) begin
          to_writer = 1'b1;
          o_rec_rcv = 1'b1;
          o_bits = i_bits;
        end else if (mbx_ok) begin
          to_mbx = 1'b1;
        end else begin
          ending = 1'b1;
          o_send.status = ST_UNCORRECTABLE;
        end
      end

      EV_RRDROP: begin
        ending = 1'b1;
        o_send.status = i_status;
      end

      // A granted mailbox slot that meets a discard is given back at once.
      EV_MGRANT: begin
        if (i_ok && !i_disc) begin
          o_push = 1'b1;
          o_list = LIST_W'(LIST_SS) + LIST_W'(i_ctx.queue);
          o_mbx_we = 1'b1;
          o_mbx = 1'b1;
        end else begin
          ending = 1'b1;
          o_send.status = i_disc ? ST_ABORTED : ST_UNCORRECTABLE;
          o_mev = i_ok;
        end
      end

      EV_MDONE: begin
        if (i_mdn == MDN_SOFT) begin
          mbx_keep = 1'b1;
        end else if (i_disc) begin
          ending = 1'b1;
          o_send.status = ST_ABORTED;
        end else if (i_status == ST_OK) begin
          to_writer = 1'b1;
          o_rec_rcv = 1'b1;
          o_bits = i_bits;
        end else begin
          ending = 1'b1;
          o_send.status = i_status;
        end
      end

      // A rebuilt sector is delivered with no bit count.
      EV_XRES: begin
        if (i_disc) begin
          ending = 1'b1;
          o_send.status = ST_ABORTED;
        end else if (i_ok) begin
          to_writer = 1'b1;
          o_rec_rcv = 1'b1;
          o_rec_xor = 1'b1;
        end else begin
          ending = 1'b1;
          o_send.status = ST_UNCORRECTABLE;
        end
      end

      // Discarded list heads, and rebuild-wait heads while XOR_SHARE is zero
      default: begin
        ending = 1'b1;
        o_send.status = i_disc ? ST_ABORTED : ST_UNCORRECTABLE;
      end
    endcase

    // FAILED DECODE OF A NORMAL READ
    // The first failure marks the slot in recovery. The steps are tried in
    // order, and the sector ends only when none is left.
    if (failed) begin
      o_mark = (i_step == STEP_HARD);
      if (retry_ok) begin
        o_push = 1'b1;
        o_list = die_list(i_ctx.chan, i_ctx.die);
        o_row_we = 1'b1;
        o_row = i_row + 1'b1;
      end else if (soft_ok) begin
        o_push = 1'b1;
        o_list = LIST_W'(LIST_SS) + LIST_W'(i_ctx.queue);
      end else if (chase_ok) begin
        o_push = 1'b1;
        o_list = LIST_W'(LIST_CH) + LIST_W'(i_ctx.queue);
      end else if (i_step == STEP_CENTRE && mbx_ok) begin
        to_mbx = 1'b1;
      end else begin
        ending = 1'b1;
        o_send.status = ST_UNCORRECTABLE;
      end
    end

    // REBUILD JOIN
    // A normal read that would end UNCORRECTABLE here waits for a rebuild
    // instead. A rebuild's own failure and a flushed head end as they are.
    if (ending && o_send.status == ST_UNCORRECTABLE && i_join && !i_disc && !scrub
        && i_ctx.mode.kind != KIND_META && !(i_kind inside {EV_XRES, EV_DROP})) begin
      ending = 1'b0;
      to_xor = 1'b1;
      o_push = 1'b1;
      o_list = LIST_W'(LIST_XW) + LIST_W'(i_ctx.queue);
    end

    if (to_writer) begin
      o_push = 1'b1;
      o_list = LIST_W'(LIST_WR);
    end
    if (to_mbx) begin
      o_push = 1'b1;
      o_list = LIST_W'(LIST_MB) + LIST_W'(i_ctx.queue);
    end
    o_end = ending;
    if (ending) o_state = RS_FREE;
    else if (fill || mbx_keep) o_state = RS_MBX;
    else o_state = RS_LIST;

    // MAILBOX NEWS
    // A flagged sector that leaves before the hand-over gives its mailbox
    // slot back. After MEV_FILL the flag is clear, so the later end of the
    // sector sends nothing.
    if (fill) begin
      o_mev = 1'b1;
      o_mev_kind = MEV_FILL;
      o_mbx_we = 1'b1;
    end else if (i_mbx && (ending || to_writer || to_xor)) begin
      o_mev = 1'b1;
      o_mbx_we = 1'b1;
    end

    // A soft slot goes back once its sector ends or is delivered, before a
    // mailbox wait, and once the mailbox has copied its map.
    o_release = i_holds && (ending || to_writer || to_mbx || mbx_keep || to_xor);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(o_push && o_end))
  else $error("ilc_rcv_step: event both pushes and ends its sector");
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && o_release) |-> i_holds)
  else $error("ilc_rcv_step: release without a soft slot");
  a_end_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && o_end && i_holds) |-> o_release)
  else $error("ilc_rcv_step: end keeps the soft slot");
  a_soft_rereads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_kind == EV_SOFT) |-> (o_push && o_list == die_list(
      i_ctx.chan, i_ctx.die
  )))
  else $error("ilc_rcv_step: soft grant not sent to its die");
  a_discard_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_disc && !(i_kind inside {EV_SOFT, EV_RRDROP})
     && !(i_kind == EV_MDONE && i_mdn == MDN_SOFT))
    |-> (o_end && o_send.status == ST_ABORTED))
  else $error("ilc_rcv_step: discarded sector not ended");
  a_fill_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && o_mev && o_mev_kind == MEV_FILL) |-> (i_mbx && i_holds && i_rkind == RK_CENTRE))
  else $error("ilc_rcv_step: mailbox fill without a flagged centre read");
  a_mdone_soft_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_kind == EV_MDONE && i_mdn == MDN_SOFT) |-> i_holds)
  else $error("ilc_rcv_step: MDN_SOFT for a sector without a soft slot");
  a_flag_no_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_mbx) |-> !(o_push && o_list == LIST_W'(LIST_DEC) + LIST_W'(i_ctx.queue)))
  else $error("ilc_rcv_step: flagged sector sent to hard decode");
`endif

endmodule
