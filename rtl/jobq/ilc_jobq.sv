// Job manager: queue states, descriptor checks and admission, around the fetch, table, event and completion units.
module ilc_jobq
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // CONFIGURATION
  input  queue_cfg_t                             i_qcfg [NUM_QUEUES],
  input  logic [NUM_QUEUES-1:0]                  i_q_start,
  input  logic [NUM_QUEUES-1:0]                  i_q_abort,
  input  mode_t                                  i_mode [NUM_QUEUES][NUM_PTYPES],
  input  logic [NUM_CHAN-1:0]                    i_chan_reset,
  output queue_stat_t                            o_qstat [NUM_QUEUES],
  output logic [NUM_QUEUES-1:0]                  o_q_aborting,
  output logic [NUM_QUEUES-1:0]                  o_q_disable,
  output logic [NUM_QUEUES-1:0]                  o_cpl_irq,
  output logic [NUM_QUEUES-1:0]                  o_fetch_halt,
  output logic [NUM_QUEUES-1:0]                  o_cq_halt,

  // AXI READ
  output logic                                   o_m_arvalid,
  input  logic                                   i_m_arready,
  output logic [AXI_AW-1:0]                      o_m_araddr,
  output logic [7:0]                             o_m_arlen,
  input  logic                                   i_m_rvalid,
  output logic                                   o_m_rready,
  input  logic [AXI_DW-1:0]                      i_m_rdata,
  input  logic [1:0]                             i_m_rresp,
  input  logic                                   i_m_rlast,

  // DISPATCH
  output logic [NUM_CHAN-1:0]                    o_disp_valid,
  input  logic [NUM_CHAN-1:0]                    i_disp_ready,
  output disp_t                                  o_disp [NUM_CHAN],
  input  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] i_die_idle,
  output logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0] o_die_wait,
  input  logic [NUM_DIES-1:0][NUM_QUEUES-1:0]    i_park_wait,
  output logic                                   o_park_end,
  output logic [GDIE_W+QUEUE_W-1:0]              o_park_end_dq,

  // JOB AND SECTOR ENDS
  input  logic [NUM_CHAN-1:0]                    i_jobend_valid,
  output logic [NUM_CHAN-1:0]                    o_jobend_ready,
  input  jobend_t                                i_jobend [NUM_CHAN],
  input  logic                                   i_wdone_valid,
  output logic                                   o_wdone_ready,
  input  sect_end_t                              i_wdone,
  input  logic                                   i_send_valid,
  output logic                                   o_send_ready,
  input  sect_end_t                              i_send,

  // WRITER LOOKUPS
  input  logic                                   i_sect_lk_valid,
  input  logic [JOB_W-1:0]                       i_sect_lk_job,
  input  logic [SECT_W-1:0]                      i_sect_lk_rel,
  output sect_lk_t                               o_sect_lk,
  input  logic                                   i_seg_lk_valid,
  input  logic [JOB_W-1:0]                       i_seg_lk_job,
  input  logic [SEG_W-1:0]                       i_seg_lk_idx,
  output seg_lk_t                                o_seg_lk,

  // COMPLETIONS
  output logic                                   o_cpl_valid,
  input  logic                                   i_cpl_ready,
  output cpl_req_t                               o_cpl,
  input  logic                                   i_cpl_done_valid,
  input  cpl_done_t                              i_cpl_done,

  // JOB TAGS AT ADMISSION
  output logic                                   o_tag_we,
  output logic [JOB_W-1:0]                       o_tag_job,
  output logic [15:0]                            o_tag
);

  localparam int SPEC_W = 4;
  localparam int ADM_QSHIFT = 5;                          // weight 1 admits one 32-sector job a visit

  // QUEUE CONFIGURATION
  logic [NUM_QUEUES-1:0][AXI_AW-1:0]     sq_base;
  logic [NUM_QUEUES-1:0][RSIZE_W-1:0]    sq_size;
  logic [NUM_QUEUES-1:0][RING_W-1:0]     sq_tail;
  logic [NUM_QUEUES-1:0][AXI_AW-1:0]     cq_base;
  logic [NUM_QUEUES-1:0][RSIZE_W-1:0]    cq_size;
  logic [NUM_QUEUES-1:0][RING_W-1:0]     cq_head;
  logic [NUM_QUEUES-1:0][7:0]            weight;
  logic [NUM_QUEUES-1:0]                 enable;

  // QUEUE STATE
  qstate_e                               state_r [NUM_QUEUES];
  logic [NUM_QUEUES-1:0][OPEN_W-1:0]     jobs_r;          // table jobs without a completion response
  logic [NUM_QUEUES-1:0][SPEC_W-1:0]     specs_r;         // staged completions in flight
  logic [NUM_QUEUES-1:0]                 start;
  logic [NUM_QUEUES-1:0]                 aborting;
  logic [NUM_QUEUES-1:0]                 idle;
  logic [NUM_QUEUES-1:0]                 fetch_en;
  logic [NUM_QUEUES-1:0]                 disable_r;

  // FETCH
  logic [NUM_QUEUES-1:0][RING_W-1:0]     sq_head;
  logic [NUM_QUEUES-1:0]                 inflight;
  logic [NUM_QUEUES-1:0]                 fetch_err;
  logic [NUM_QUEUES-1:0]                 staged;
  logic [NUM_QUEUES-1:0]                 staged_err;
  desc_t                                 desc [NUM_QUEUES];
  desc_chk_t                             desc_chk [NUM_QUEUES];
  logic [NUM_QUEUES-1:0][COUNT_W-1:0]    adm_cost;
  logic [NUM_QUEUES-1:0]                 take;
  logic                                  segq_full;
  logic                                  skip_full;
  seg_job_t                              segq;
  logic                                  sbeat_valid;
  logic                                  sbeat_ready;
  rd_tag_t                               sbeat_tag;
  logic [AXI_DW-1:0]                     sbeat_data;
  logic                                  sbeat_err;
  logic                                  sbeat_last;
  logic                                  seg_done;
  logic [JOB_W-1:0]                      seg_job;
  seg_res_e                              seg_res;

  // CHECKS AND ADMISSION
  logic [NUM_QUEUES-1:0]                 stable_r;        // staged descriptor also staged in the last cycle
  logic [NUM_QUEUES-1:0]                 bad_r;
  mode_t                                 mode_r [NUM_QUEUES];
  logic [NUM_QUEUES-1:0]                 spec_now;
  spec_cpl_t                             spec_cpl [NUM_QUEUES];
  logic [NUM_QUEUES-1:0]                 spec_req_r;
  spec_cpl_t                             spec_r [NUM_QUEUES];
  logic [NUM_QUEUES-1:0]                 spec_take;
  logic [NUM_QUEUES-1:0]                 adm_req;
  logic [NUM_QUEUES-1:0]                 adm_req_r;
  logic [NUM_QUEUES-1:0]                 adm_ready;
  logic [NUM_QUEUES-1:0]                 want_more;
  logic                                  grant_valid;
  logic [QUEUE_W-1:0]                    grant_queue;
  logic                                  adm_take;
  desc_t                                 adm_desc;
  logic                                  adm_r;
  logic [JOB_W-1:0]                      adm_job_r;
  logic [QUEUE_W-1:0]                    adm_queue_r;
  desc_t                                 adm_desc_r;
  mode_t                                 adm_mode_r;
  logic                                  adm_meta;
  disp_t                                 adm_disp;

  // TABLE AND EVENTS
  logic                                  free_ok;
  logic [JOB_W-1:0]                      free_job;
  logic                                  kill_valid;
  logic                                  kill_ready;
  logic [JOB_W-1:0]                      kill_job;
  status_e                               kill_status;
  logic                                  fin;
  logic [JOB_W-1:0]                      fin_job;
  logic                                  job_end;       // final job end taken
  logic [JOB_W-1:0]                      job_end_job;
  logic [NUM_JOBS-1:0][QUEUE_W-1:0]      job_queue;
  logic [NUM_JOBS-1:0][COUNT_W-1:0]      job_count;
  logic [NUM_JOBS-1:0]                   job_crhit;
  logic [NUM_JOBS-1:0]                   job_alloc;
  logic [NUM_JOBS-1:0][SECT_W-1:0]       job_skip;
  logic                                  park;
  logic [JOB_W-1:0]                      park_job;
  logic [SECT_W-1:0]                     park_resume;
  logic [NUM_QUEUES-1:0]                 list_ne;
  logic [NUM_QUEUES-1:0][JOB_W-1:0]      list_head;
  logic                                  pop;
  logic [QUEUE_W-1:0]                    pop_queue;
  logic                                  acc_re;
  logic [JOB_W-1:0]                      acc_job;
  acc_t                                  acc;

  // COMPLETIONS
  logic [NUM_QUEUES-1:0][RING_W-1:0]     cq_tail;
  logic [NUM_QUEUES-1:0]                 cq_err;
  logic                                  release_valid;
  logic [JOB_W-1:0]                      release_job;
  logic [NUM_QUEUES-1:0]                 job_done;
  logic [NUM_QUEUES-1:0]                 spec_done;

  // CONFIGURATION FIELDS
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_base[q] = i_qcfg[q].sq_base;
      sq_size[q] = ring_size(i_qcfg[q].sq_size);
      sq_tail[q] = i_qcfg[q].sq_tail;
      cq_base[q] = i_qcfg[q].cq_base;
      cq_size[q] = ring_size(i_qcfg[q].cq_size);
      cq_head[q] = i_qcfg[q].cq_head;
      weight[q] = i_qcfg[q].weight;
      enable[q] = i_qcfg[q].enable;
    end
  end

  // QUEUE STATES
  // A start during an abort is ignored: the abort finishes first and then
  // clears ENABLE.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      aborting[q] = (state_r[q] == QS_ABORTING);
      start[q] = i_q_start[q] && !aborting[q];
      idle[q] = (jobs_r[q] == '0) && (specs_r[q] == '0) && !staged[q] && !inflight[q];
      fetch_en[q] = (state_r[q] == QS_ACTIVE) && enable[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) state_r[q] <= QS_DISABLED;
      disable_r <= '0;
    end else begin
      disable_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        case (state_r[q])
          QS_DISABLED: begin
            if (start[q]) state_r[q] <= QS_ACTIVE;
          end
          QS_ACTIVE, QS_HALTED: begin
            if (start[q]) state_r[q] <= QS_ACTIVE;
            else if (i_q_abort[q]) state_r[q] <= QS_ABORTING;
            else if (fetch_err[q] || cq_err[q]) state_r[q] <= QS_HALTED;
            else if (!enable[q] && idle[q]) state_r[q] <= QS_DISABLED;
          end
          default: begin
            if (idle[q]) begin
              state_r[q] <= QS_DISABLED;
              disable_r[q] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r <= '0;
      specs_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        jobs_r[q] <= jobs_r[q] + OPEN_W'(adm_take && (grant_queue == QUEUE_W'(q))) - OPEN_W'(job_done[q]);
        specs_r[q] <= specs_r[q] + SPEC_W'(spec_take[q]) - SPEC_W'(spec_done[q]);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_qstat[q] = '{sq_head: sq_head[q], cq_tail: cq_tail[q], state: state_r[q]};
    end
  end

  assign o_q_aborting = aborting;
  assign o_q_disable = disable_r;
  assign o_fetch_halt = fetch_err;
  assign o_cq_halt = cq_err;

  // DESCRIPTOR CHECKS
  // The mode word of the oldest staged descriptor is registered with the
  // checks that depend on it, and admission copies that register, so a job
  // never runs with a mode it was not checked against. Both are valid from
  // the second cycle a descriptor is staged, which stable_r marks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stable_r <= '0;
    else stable_r <= staged & ~take;
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      mode_t mode;
      mode = i_mode[q][desc[q].ptype];
      mode_r[q] <= mode;
      bad_r[q] <= desc_bad(desc_chk[q], desc[q].meta_en, mode.sect_1k, mode.kind == KIND_META);
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      spec_now[q] = staged[q] && (staged_err[q] || (stable_r[q] && (bad_r[q] || aborting[q])));
      spec_cpl[q].sq_index = desc[q].sq_index;
      if (staged_err[q]) begin
        spec_cpl[q].tag = '0;
        spec_cpl[q].count = '0;
        spec_cpl[q].status = ST_FETCH_ERROR;
      end else begin
        spec_cpl[q].tag = desc[q].tag;
        spec_cpl[q].count = desc[q].count;
        spec_cpl[q].status = bad_r[q] ? ST_DESC_ERROR : ST_ABORTED;
      end
    end
  end

  // Completions made from the staging slot are offered one cycle after the
  // check, which keeps the check off the completion unit's RAM enables. A
  // take drops the offer, because the slot then holds the next descriptor.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) spec_req_r <= '0;
    else spec_req_r <= spec_now & ~take;
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) spec_r[q] <= spec_cpl[q];
  end

  // A queue with a staged descriptor keeps its request up in the first
  // cycle, before the checks are known, so its turn does not pass. The
  // grant is taken only once the checks have passed.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic open;
      open = !aborting[q] && ((state_r[q] == QS_ACTIVE) || (state_r[q] == QS_HALTED)) &&
             (jobs_r[q] < OPEN_W'(i_qcfg[q].out_limit));
      adm_req[q] = (staged[q] ? !(staged_err[q] || (stable_r[q] && bad_r[q]) || spec_req_r[q]) :
                                (inflight[q] || want_more[q])) && open;
      adm_ready[q] = stable_r[q] && !staged_err[q] && !bad_r[q] && !spec_req_r[q] && !spec_take[q] && open;
    end
  end

  // ADMISSION
  // A queue keeps requesting while its next descriptor is on the way, with
  // cost 0, so it does not lose its deficit between two staged descriptors.
  // The arbiter sees the requests one cycle late, which keeps the checks and
  // the queue state off its deficits, and a grant is taken only while the
  // queue is still ready. The cost is a staging register of its own.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) want_more[q] = fetch_en[q] && (sq_head[q] != sq_tail[q]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) adm_req_r <= '0;
    else adm_req_r <= adm_req;
  end

  ilc_wdrr #(
    .N      (NUM_QUEUES),
    .COST_W (COUNT_W),
    .QSHIFT (ADM_QSHIFT)
  ) u_wdrr (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req         (adm_req_r),
    .i_cost        (adm_cost),
    .i_weight      (weight),
    .o_grant_valid (grant_valid),
    .o_grant_idx   (grant_queue),
    .i_grant_take  (adm_take)
  );

  assign adm_take = grant_valid && adm_ready[grant_queue] && free_ok && !segq_full && !skip_full;
  assign adm_desc = desc[grant_queue];

  // The take moves the staging slot, the queue counts and the free entry in
  // its own cycle. Table, RAM and list writes follow one cycle later from
  // these registers, which keep the grant off their fan-out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) adm_r <= 1'b0;
    else adm_r <= adm_take;
  end

  always_ff @(posedge i_clk) begin
    adm_job_r <= free_job;
    adm_queue_r <= grant_queue;
    adm_desc_r <= adm_desc;
    adm_mode_r <= mode_clean(mode_r[grant_queue]);
  end

  assign adm_meta = (adm_mode_r.kind == KIND_META);

  always_comb begin
    adm_disp = '{
      job: adm_job_r,
      queue: adm_queue_r,
      die: adm_desc_r.die,
      ptype: adm_desc_r.ptype,
      row: adm_desc_r.row,
      first: adm_desc_r.first,
      count: adm_desc_r.count,
      skip: '0,
      mode: adm_mode_r
    };
    segq = '{
      job: adm_job_r,
      seg_addr: adm_desc_r.seg_addr,
      segs: adm_desc_r.segs,
      count: adm_desc_r.count,
      sect_1k: adm_mode_r.sect_1k
    };
    take = spec_take;
    if (adm_take) take[grant_queue] = 1'b1;
  end

  // FETCH
  ilc_jobq_fetch u_fetch (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_fetch_en    (fetch_en & ~i_q_start),
    .i_start       (start),
    .i_drop        (aborting),
    .i_sq_base     (sq_base),
    .i_sq_size     (sq_size),
    .i_sq_tail     (sq_tail),
    .o_sq_head     (sq_head),
    .o_inflight    (inflight),
    .o_fetch_err   (fetch_err),
    .o_staged      (staged),
    .o_staged_err  (staged_err),
    .o_desc        (desc),
    .o_chk         (desc_chk),
    .o_cost        (adm_cost),
    .i_take        (take),
    .i_segq_push   (adm_r && !adm_meta),
    .i_segq        (segq),
    .o_segq_full   (segq_full),
    .o_sbeat_valid (sbeat_valid),
    .i_sbeat_ready (sbeat_ready),
    .o_sbeat_tag   (sbeat_tag),
    .o_sbeat_data  (sbeat_data),
    .o_sbeat_err   (sbeat_err),
    .o_sbeat_last  (sbeat_last),
    .o_m_arvalid   (o_m_arvalid),
    .i_m_arready   (i_m_arready),
    .o_m_araddr    (o_m_araddr),
    .o_m_arlen     (o_m_arlen),
    .i_m_rvalid    (i_m_rvalid),
    .o_m_rready    (o_m_rready),
    .i_m_rdata     (i_m_rdata),
    .i_m_rresp     (i_m_rresp),
    .i_m_rlast     (i_m_rlast)
  );

  // SEGMENT AND SECTOR TABLES
  ilc_jobq_seg u_seg (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_sbeat_valid   (sbeat_valid),
    .o_sbeat_ready   (sbeat_ready),
    .i_sbeat_tag     (sbeat_tag),
    .i_sbeat_data    (sbeat_data),
    .i_sbeat_err     (sbeat_err),
    .i_sbeat_last    (sbeat_last),
    .o_done_valid    (seg_done),
    .o_done_job      (seg_job),
    .o_done_res      (seg_res),
    .i_meta_we       (adm_r),
    .i_meta_job      (adm_job_r),
    .i_meta_en       (adm_desc_r.meta_en),
    .i_meta_addr     (adm_desc_r.meta_addr[AXI_AW-1:4]),
    .i_meta_only     (adm_meta),
    .o_skip_full     (skip_full),
    .i_sect_lk_valid (i_sect_lk_valid),
    .i_sect_lk_job   (i_sect_lk_job),
    .i_sect_lk_rel   (i_sect_lk_rel),
    .o_sect_lk       (o_sect_lk),
    .i_seg_lk_valid  (i_seg_lk_valid),
    .i_seg_lk_job    (i_seg_lk_job),
    .i_seg_lk_idx    (i_seg_lk_idx),
    .o_seg_lk        (o_seg_lk)
  );

  // JOB TABLE AND DISPATCH
  ilc_jobq_tab u_tab (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_free_ok      (free_ok),
    .o_free_job     (free_job),
    .i_take         (adm_take),
    .i_alloc        (adm_r),
    .i_alloc_disp   (adm_disp),
    .i_alloc_chan   (adm_desc_r.chan),
    .i_seg_done     (seg_done),
    .i_seg_job      (seg_job),
    .i_seg_res      (seg_res),
    .i_aborting     (aborting),
    .i_chan_reset   (i_chan_reset),
    .o_kill_valid   (kill_valid),
    .i_kill_ready   (kill_ready),
    .o_kill_job     (kill_job),
    .o_kill_status  (kill_status),
    .i_fin          (fin),
    .i_fin_job      (fin_job),
    .i_end          (job_end),
    .i_end_job      (job_end_job),
    .i_release      (release_valid),
    .i_release_job  (release_job),
    .o_job_queue    (job_queue),
    .o_job_count    (job_count),
    .o_job_crhit    (job_crhit),
    .o_job_alloc    (job_alloc),
    .o_job_skip     (job_skip),
    .i_park         (park),
    .i_park_job     (park_job),
    .i_park_resume  (park_resume),
    .i_park_wait    (i_park_wait),
    .o_park_end     (o_park_end),
    .o_park_end_dq  (o_park_end_dq),
    .o_disp_valid   (o_disp_valid),
    .i_disp_ready   (i_disp_ready),
    .o_disp         (o_disp),
    .i_die_idle     (i_die_idle),
    .o_die_wait     (o_die_wait)
  );

  // JOB STATUS
  ilc_jobq_evt u_evt (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wdone_valid  (i_wdone_valid),
    .o_wdone_ready  (o_wdone_ready),
    .i_wdone        (i_wdone),
    .i_send_valid   (i_send_valid),
    .o_send_ready   (o_send_ready),
    .i_send         (i_send),
    .i_jobend_valid (i_jobend_valid),
    .o_jobend_ready (o_jobend_ready),
    .i_jobend       (i_jobend),
    .i_kill_valid   (kill_valid),
    .o_kill_ready   (kill_ready),
    .i_kill_job     (kill_job),
    .i_kill_status  (kill_status),
    .i_alloc        (adm_r),
    .i_alloc_job    (adm_job_r),
    .i_job_queue    (job_queue),
    .i_job_count    (job_count),
    .i_job_crhit    (job_crhit),
    .i_job_alloc    (job_alloc),
    .i_job_skip     (job_skip),
    .i_aborting     (aborting),
    .o_park         (park),
    .o_park_job     (park_job),
    .o_park_resume  (park_resume),
    .o_end          (job_end),
    .o_end_job      (job_end_job),
    .o_fin          (fin),
    .o_fin_job      (fin_job),
    .o_list_ne      (list_ne),
    .o_list_head    (list_head),
    .i_pop          (pop),
    .i_pop_queue    (pop_queue),
    .i_acc_re       (acc_re),
    .i_acc_job      (acc_job),
    .o_acc          (acc)
  );

  // COMPLETIONS
  ilc_jobq_cpl u_cpl (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_start          (start),
    .i_cq_base        (cq_base),
    .i_cq_size        (cq_size),
    .i_cq_head        (cq_head),
    .o_cq_tail        (cq_tail),
    .o_cpl_irq        (o_cpl_irq),
    .o_cq_err         (cq_err),
    .i_info_we        (adm_r),
    .i_info_job       (adm_job_r),
    .i_info           ('{tag: adm_desc_r.tag, sq_index: adm_desc_r.sq_index, count: adm_desc_r.count}),
    .i_list_ne        (list_ne),
    .i_list_head      (list_head),
    .o_pop            (pop),
    .o_pop_queue      (pop_queue),
    .o_acc_re         (acc_re),
    .o_acc_job        (acc_job),
    .i_acc            (acc),
    .i_spec_req       (spec_req_r),
    .i_spec           (spec_r),
    .o_spec_take      (spec_take),
    .o_release        (release_valid),
    .o_release_job    (release_job),
    .o_job_done       (job_done),
    .o_spec_done      (spec_done),
    .o_cpl_valid      (o_cpl_valid),
    .i_cpl_ready      (i_cpl_ready),
    .o_cpl            (o_cpl),
    .i_cpl_done_valid (i_cpl_done_valid),
    .i_cpl_done       (i_cpl_done)
  );

  // TAG COPY
  assign o_tag_we = adm_r;
  assign o_tag_job = adm_job_r;
  assign o_tag = adm_desc_r.tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(adm_take && spec_take[grant_queue]))
    else $error("ilc_jobq: staged descriptor admitted and completed at once");
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_chk
    a_jobs_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_done[q] |-> (jobs_r[q] != '0))
      else $error("ilc_jobq: queue job count underflow");
    a_specs_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spec_done[q] |-> (specs_r[q] != '0))
      else $error("ilc_jobq: staged completion count underflow");
  end
`endif

endmodule
