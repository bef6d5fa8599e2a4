// Job table, built from its entries and its job lists with dispatch.
module ilc_jobq_tab
  import ilc_pkg::*;
  import ilc_jobq_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // ALLOCATION
  output logic                                    o_free_ok,
  output logic [JOB_W-1:0]                        o_free_job,
  input  logic                                    i_take,
  input  logic                                    i_alloc,
  input  disp_t                                   i_alloc_disp,
  input  logic [CHAN_W-1:0]                       i_alloc_chan,

  // SEGMENT LISTS
  input  logic                                    i_seg_done,
  input  logic [JOB_W-1:0]                        i_seg_job,
  input  seg_res_e                                i_seg_res,

  // CANCEL CAUSES
  input  logic [NUM_QUEUES-1:0]                   i_aborting,
  input  logic [NUM_CHAN-1:0]                     i_chan_reset,

  // KILL EVENTS
  output logic                                    o_kill_valid,
  input  logic                                    i_kill_ready,
  output logic [JOB_W-1:0]                        o_kill_job,
  output status_e                                 o_kill_status,

  // JOB LIFE
  input  logic                                    i_fin,
  input  logic [JOB_W-1:0]                        i_fin_job,
  input  logic                                    i_end,
  input  logic [JOB_W-1:0]                        i_end_job,
  input  logic                                    i_release,
  input  logic [JOB_W-1:0]                        i_release_job,
  output logic [NUM_JOBS-1:0][QUEUE_W-1:0]        o_job_queue,
  output logic [NUM_JOBS-1:0][COUNT_W-1:0]        o_job_count,
  output logic [NUM_JOBS-1:0]                     o_job_crhit,
  output logic [NUM_JOBS-1:0]                     o_job_alloc,
  output logic [NUM_JOBS-1:0][SECT_W-1:0]         o_job_skip,

  // PARKED JOBS
  input  logic                                    i_park,
  input  logic [JOB_W-1:0]                        i_park_job,
  input  logic [SECT_W-1:0]                       i_park_resume,
  input  logic [NUM_DIES-1:0][NUM_QUEUES-1:0]     i_park_wait,
  output logic                                    o_park_end,
  output logic [GDIE_W+QUEUE_W-1:0]               o_park_end_dq,

  // DISPATCH
  output logic [NUM_CHAN-1:0]                     o_disp_valid,
  input  logic [NUM_CHAN-1:0]                     i_disp_ready,
  output disp_t                                   o_disp [NUM_CHAN],
  input  logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  i_die_idle,
  output logic [NUM_CHAN-1:0][DIES_PER_CHAN-1:0]  o_die_wait
);

  // The table is laid out as its two sub-units, each within the layout's
  // cell limit.
  logic [NUM_JOBS-1:0][GDIE_W-1:0]  job_gdie;
  logic [NUM_JOBS-1:0]              job_wait;
  logic [NUM_JOBS-1:0]              job_bad;
  logic [NUM_JOBS-1:0]              job_doom;
  logic                             push;
  logic [JOB_W-1:0]                 push_job;
  logic [NUM_CHAN-1:0]              pop;
  logic [NUM_CHAN-1:0][JOB_W-1:0]   pop_job;
  logic                             requeue;
  logic [JOB_W-1:0]                 requeue_job;
  logic [SECT_W-1:0]                requeue_resume;
  logic [NUM_CHAN-1:0]              disp_take;
  logic [NUM_CHAN-1:0][JOB_W-1:0]   disp_job;

  // JOB ENTRIES
  ilc_jobq_tab_entry u_entry (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_free_ok        (o_free_ok),
    .o_free_job       (o_free_job),
    .i_take           (i_take),
    .i_alloc          (i_alloc),
    .i_alloc_job      (i_alloc_disp.job),
    .i_alloc_queue    (i_alloc_disp.queue),
    .i_alloc_chan     (i_alloc_chan),
    .i_alloc_die      (i_alloc_disp.die),
    .i_alloc_count    (i_alloc_disp.count),
    .i_seg_done       (i_seg_done),
    .i_seg_job        (i_seg_job),
    .i_seg_res        (i_seg_res),
    .i_aborting       (i_aborting),
    .i_chan_reset     (i_chan_reset),
    .o_kill_valid     (o_kill_valid),
    .i_kill_ready     (i_kill_ready),
    .o_kill_job       (o_kill_job),
    .o_kill_status    (o_kill_status),
    .i_fin            (i_fin),
    .i_fin_job        (i_fin_job),
    .i_end            (i_end),
    .i_end_job        (i_end_job),
    .i_release        (i_release),
    .i_release_job    (i_release_job),
    .o_job_queue      (o_job_queue),
    .o_job_count      (o_job_count),
    .o_job_crhit      (o_job_crhit),
    .o_job_alloc      (o_job_alloc),
    .o_job_skip       (o_job_skip),
    .o_park_end       (o_park_end),
    .o_park_end_dq    (o_park_end_dq),
    .o_job_gdie       (job_gdie),
    .o_job_wait       (job_wait),
    .o_job_bad        (job_bad),
    .o_job_doom       (job_doom),
    .i_push           (push),
    .i_push_job       (push_job),
    .i_pop            (pop),
    .i_pop_job        (pop_job),
    .i_requeue        (requeue),
    .i_requeue_job    (requeue_job),
    .i_requeue_resume (requeue_resume),
    .i_disp_take      (disp_take),
    .i_disp_job       (disp_job)
  );

  // LISTS AND DISPATCH
  ilc_jobq_tab_list u_list (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_alloc          (i_alloc),
    .i_alloc_disp     (i_alloc_disp),
    .i_seg_done       (i_seg_done),
    .i_seg_job        (i_seg_job),
    .i_seg_res        (i_seg_res),
    .i_aborting       (i_aborting),
    .i_chan_reset     (i_chan_reset),
    .i_park           (i_park),
    .i_park_job       (i_park_job),
    .i_park_resume    (i_park_resume),
    .i_park_wait      (i_park_wait),
    .o_disp_valid     (o_disp_valid),
    .i_disp_ready     (i_disp_ready),
    .o_disp           (o_disp),
    .i_die_idle       (i_die_idle),
    .o_die_wait       (o_die_wait),
    .i_job_queue      (o_job_queue),
    .i_job_gdie       (job_gdie),
    .i_job_skip       (o_job_skip),
    .i_job_wait       (job_wait),
    .i_job_bad        (job_bad),
    .i_job_doom       (job_doom),
    .o_push           (push),
    .o_push_job       (push_job),
    .o_pop            (pop),
    .o_pop_job        (pop_job),
    .o_requeue        (requeue),
    .o_requeue_job    (requeue_job),
    .o_requeue_resume (requeue_resume),
    .o_disp_take      (disp_take),
    .o_disp_job       (disp_job)
  );

  // ASSERTIONS
  // These read flags of both sub-units.
`ifndef SYNTHESIS
  a_park_running: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park |-> o_job_alloc[i_park_job] && !job_wait[i_park_job] && !u_entry.listed_r[i_park_job] &&
               !u_entry.killed_r[i_park_job] && !u_entry.fin_r[i_park_job])
    else $error("ilc_jobq_tab: parking job end for a job that is not dispatched");
  a_park_resume: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park |-> (i_park_resume >= o_job_skip[i_park_job]) && (COUNT_W'(i_park_resume) < o_job_count[i_park_job]))
    else $error("ilc_jobq_tab: parked job resumes outside its unread sectors");
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk
    a_disp_head: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[c] |-> u_list.ne_r[{CHAN_W'(c), u_list.pend_die_r[c]}][o_disp[c].queue] &&
                          (u_list.head_r[{CHAN_W'(c), u_list.pend_die_r[c]}][o_disp[c].queue] == o_disp[c].job) &&
                          job_wait[o_disp[c].job] && u_entry.listed_r[o_disp[c].job])
      else $error("ilc_jobq_tab: dispatched job is not the head of its list");
    a_disp_skip: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[c] |-> (o_disp[c].skip == (u_entry.parked_r[o_disp[c].job] ? o_job_skip[o_disp[c].job] : '0)))
      else $error("ilc_jobq_tab: skip of the offered job differs from its resume point");
  end

  a_tail_listed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (u_list.last_r & ~u_entry.listed_r) == '0)
    else $error("ilc_jobq_tab: tail flag of a job that is not listed");

  // A parked job stays the head of its list until it leaves, so a die and
  // queue have at most one.
  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_chk_park
    a_parked_head: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_entry.parked_r[j] && u_entry.listed_r[j] |-> u_list.ne_r[job_gdie[j]][o_job_queue[j]] &&
                                                     (u_list.head_r[job_gdie[j]][o_job_queue[j]] == JOB_W'(j)))
      else $error("ilc_jobq_tab: parked job %0d is not the head of its list", j);
  end
`endif

endmodule
