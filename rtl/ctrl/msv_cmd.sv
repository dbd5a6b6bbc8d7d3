// Job life cycle: descriptor fetch, selection, admission, release and completion records.
// Fetch keeps one head register per ring, admission decides one head at a time against
// a reservation table on an internal cycle counter, and the job table releases, exports
// and retires the taken jobs in admission order.
module msv_cmd
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    input  logic                             clk,
    // The bound checker's disable iff samples the reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [     CYCLE_W-1:0] timebase,
    input  logic                             slot_strobe,
    input  msv_regs_cfg_t                    regs_cmd_cfg,
    output msv_cmd_stat_t                    cmd_regs_stat,
    output msv_desc_req_t                    cmd_dma_desc_req,
    output logic                             cmd_dma_desc_req_valid,
    input  logic                             dma_cmd_desc_req_ready,
    input  msv_desc_rsp_t                    dma_cmd_desc_rsp,
    input  logic                             dma_cmd_desc_rsp_valid,
    output msv_pf_req_t                      cmd_dma_pf_req,
    output logic                             cmd_dma_pf_req_valid,
    input  logic                             dma_cmd_pf_req_ready,
    output logic                             cmd_dma_pf_cancel_valid,
    output logic          [      SLOT_W-1:0] cmd_dma_pf_cancel_slot,
    input  msv_pf_rsp_t                      dma_cmd_pf_rsp,
    input  logic                             dma_cmd_pf_rsp_valid,
    output msv_exp_req_t                     cmd_dma_exp_req,
    output logic                             cmd_dma_exp_req_valid,
    input  logic                             dma_cmd_exp_req_ready,
    output logic          [EXPORT_BANKS-1:0] cmd_dma_exp_abort_banks,
    input  msv_exp_rsp_t                     dma_cmd_exp_rsp,
    input  logic                             dma_cmd_exp_rsp_valid,
    output msv_rec_req_t                     cmd_dma_rec_req,
    output logic                             cmd_dma_rec_req_valid,
    input  logic                             dma_cmd_rec_req_ready,
    input  msv_rec_rsp_t                     dma_cmd_rec_rsp,
    input  logic                             dma_cmd_rec_rsp_valid,
    input  logic                             dma_cmd_rd_buserr_valid,
    input  msv_buserr_t                      dma_cmd_rd_buserr,
    input  logic                             dma_cmd_wr_buserr_valid,
    input  msv_buserr_t                      dma_cmd_wr_buserr,
    output logic                             cmd_gram_start,
    output msv_job_t                         cmd_gram_job,
    input  logic                             gram_hh_start,
    input  msv_job_t                         gram_hh_job,
    input  logic                             hh_dc_start,
    input  msv_job_t                         hh_dc_job,
    input  logic                             dc_back_start,
    input  msv_job_t                         dc_back_job,
    input  logic                             back_ub_start,
    input  msv_job_t                         back_ub_job,
    input  logic                             ub_cmd_done,
    input  msv_job_t                         ub_cmd_job
);

  logic [CYCLE_W-1:0] time_now;
  logic [CYCLE_W-1:0] time_offset;
  logic time_jump;
  logic [CYCLE_W-1:0] time_jump_size;
  logic [CYCLE_W-1:0] time_jump_old;
  logic [CYCLE_W-1:0] time_jump_new;
  logic [31:0] time_slot_count;
  logic [CYCLE_W-1:0] time_slot_time;

  msv_head_t [RINGS-1:0] fetch_admit_head;
  logic [RINGS-1:0] fetch_admit_refilling;
  msv_ring_stat_t [RINGS-1:0] fetch_ring_stat;
  logic fetch_idle;
  logic fetch_halt_event;

  logic admit_fetch_take;
  logic [RING_W-1:0] admit_fetch_take_ring;
  logic admit_jobs_valid;
  msv_decision_t admit_jobs_decision;
  msv_resv_t admit_resv;

  logic jobs_fetch_rec_done;
  logic [RING_W-1:0] jobs_fetch_rec_ring;
  logic [IRQ_W-1:0] jobs_irq_set;
  logic jobs_cnt_jobs_inc;
  logic jobs_cnt_deadline_inc;
  logic jobs_cnt_conflict_inc;
  logic [NDEFL_W-1:0] jobs_cnt_defl_add;
  logic [7:0] jobs_cnt_trunc_add;

  logic buserr_seen_q;
  msv_buserr_t buserr_q;

  msv_cmd_time u_time (
      .clk            (clk),
      .rst_n          (rst_n),
      .timebase       (timebase),
      .slot_strobe    (slot_strobe),
      .time_now       (time_now),
      .time_offset    (time_offset),
      .time_jump      (time_jump),
      .time_jump_size (time_jump_size),
      .time_jump_old  (time_jump_old),
      .time_jump_new  (time_jump_new),
      .time_slot_count(time_slot_count),
      .time_slot_time (time_slot_time)
  );

  msv_cmd_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cmd_cfg          (regs_cmd_cfg),
      .timebase              (timebase),
      .time_jump             (time_jump),
      .time_jump_size        (time_jump_size),
      .time_slot_low         (time_slot_count[7:0]),
      .time_slot_time        (time_slot_time),
      .cmd_dma_desc_req      (cmd_dma_desc_req),
      .cmd_dma_desc_req_valid(cmd_dma_desc_req_valid),
      .dma_cmd_desc_req_ready(dma_cmd_desc_req_ready),
      .dma_cmd_desc_rsp      (dma_cmd_desc_rsp),
      .dma_cmd_desc_rsp_valid(dma_cmd_desc_rsp_valid),
      .admit_fetch_take      (admit_fetch_take),
      .admit_fetch_take_ring (admit_fetch_take_ring),
      .jobs_fetch_rec_done   (jobs_fetch_rec_done),
      .jobs_fetch_rec_ring   (jobs_fetch_rec_ring),
      .fetch_admit_head      (fetch_admit_head),
      .fetch_admit_refilling (fetch_admit_refilling),
      .fetch_ring_stat       (fetch_ring_stat),
      .fetch_idle            (fetch_idle),
      .fetch_halt_event      (fetch_halt_event)
  );

  msv_cmd_admit u_admit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_cmd_cfg         (regs_cmd_cfg),
      .time_now             (time_now),
      .time_offset          (time_offset),
      .time_jump            (time_jump),
      .fetch_admit_head     (fetch_admit_head),
      .fetch_admit_refilling(fetch_admit_refilling),
      .admit_fetch_take     (admit_fetch_take),
      .admit_fetch_take_ring(admit_fetch_take_ring),
      .admit_jobs_valid     (admit_jobs_valid),
      .admit_jobs_decision  (admit_jobs_decision),
      .admit_resv           (admit_resv)
  );

  msv_cmd_jobs u_jobs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cmd_cfg           (regs_cmd_cfg),
      .timebase               (timebase),
      .time_now               (time_now),
      .time_jump              (time_jump),
      .fetch_ring_stat        (fetch_ring_stat),
      .admit_jobs_valid       (admit_jobs_valid),
      .admit_jobs_decision    (admit_jobs_decision),
      .jobs_fetch_rec_done    (jobs_fetch_rec_done),
      .jobs_fetch_rec_ring    (jobs_fetch_rec_ring),
      .cmd_dma_pf_req         (cmd_dma_pf_req),
      .cmd_dma_pf_req_valid   (cmd_dma_pf_req_valid),
      .dma_cmd_pf_req_ready   (dma_cmd_pf_req_ready),
      .cmd_dma_pf_cancel_valid(cmd_dma_pf_cancel_valid),
      .cmd_dma_pf_cancel_slot (cmd_dma_pf_cancel_slot),
      .dma_cmd_pf_rsp         (dma_cmd_pf_rsp),
      .dma_cmd_pf_rsp_valid   (dma_cmd_pf_rsp_valid),
      .cmd_dma_exp_req        (cmd_dma_exp_req),
      .cmd_dma_exp_req_valid  (cmd_dma_exp_req_valid),
      .dma_cmd_exp_req_ready  (dma_cmd_exp_req_ready),
      .cmd_dma_exp_abort_banks(cmd_dma_exp_abort_banks),
      .dma_cmd_exp_rsp        (dma_cmd_exp_rsp),
      .dma_cmd_exp_rsp_valid  (dma_cmd_exp_rsp_valid),
      .cmd_dma_rec_req        (cmd_dma_rec_req),
      .cmd_dma_rec_req_valid  (cmd_dma_rec_req_valid),
      .dma_cmd_rec_req_ready  (dma_cmd_rec_req_ready),
      .dma_cmd_rec_rsp        (dma_cmd_rec_rsp),
      .dma_cmd_rec_rsp_valid  (dma_cmd_rec_rsp_valid),
      .cmd_gram_start         (cmd_gram_start),
      .cmd_gram_job           (cmd_gram_job),
      .gram_hh_start          (gram_hh_start),
      .gram_hh_job            (gram_hh_job),
      .back_ub_start          (back_ub_start),
      .back_ub_job            (back_ub_job),
      .ub_cmd_done            (ub_cmd_done),
      .ub_cmd_job             (ub_cmd_job),
      .jobs_irq_set           (jobs_irq_set),
      .jobs_cnt_jobs_inc      (jobs_cnt_jobs_inc),
      .jobs_cnt_deadline_inc  (jobs_cnt_deadline_inc),
      .jobs_cnt_conflict_inc  (jobs_cnt_conflict_inc),
      .jobs_cnt_defl_add      (jobs_cnt_defl_add),
      .jobs_cnt_trunc_add     (jobs_cnt_trunc_add)
  );

  // Bus error capture and interrupt, one per failing burst in the cycle of its strobe. A read
  // and a write error of one cycle are taken read first, so the registers keep the write. Each
  // still reaches its own job through its response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buserr_seen_q <= 1'b0;
      buserr_q      <= '0;
    end else if (dma_cmd_rd_buserr_valid || dma_cmd_wr_buserr_valid) begin
      buserr_seen_q <= 1'b1;
      buserr_q      <= dma_cmd_wr_buserr_valid ? dma_cmd_wr_buserr : dma_cmd_rd_buserr;
    end
  end

  // Status to the registers
  always_comb begin
    cmd_regs_stat = '0;
    cmd_regs_stat.ring = fetch_ring_stat;
    cmd_regs_stat.idle = fetch_idle;
    cmd_regs_stat.timebase = timebase;
    cmd_regs_stat.slot_count = time_slot_count;
    cmd_regs_stat.slot_time = time_slot_time;
    cmd_regs_stat.tbjump_old = time_jump_old;
    cmd_regs_stat.tbjump_new = time_jump_new;
    cmd_regs_stat.buserr_seen = buserr_seen_q;
    cmd_regs_stat.buserr_source = msv_buserr_src_e'(buserr_q.source);
    cmd_regs_stat.buserr_ring = buserr_q.ring;
    cmd_regs_stat.buserr_resp = buserr_q.resp;
    cmd_regs_stat.buserr_addr = buserr_q.addr;
    cmd_regs_stat.irq_set = jobs_irq_set;
    cmd_regs_stat.irq_set[IRQ_RING_HALT] = fetch_halt_event;
    cmd_regs_stat.irq_set[IRQ_BUS_ERROR] = dma_cmd_rd_buserr_valid || dma_cmd_wr_buserr_valid;
    cmd_regs_stat.irq_set[IRQ_TIMEBASE_JUMP] = time_jump;
    cmd_regs_stat.cnt_jobs_inc = jobs_cnt_jobs_inc;
    cmd_regs_stat.cnt_deadline_inc = jobs_cnt_deadline_inc;
    cmd_regs_stat.cnt_conflict_inc = jobs_cnt_conflict_inc;
    cmd_regs_stat.cnt_defl_add = jobs_cnt_defl_add;
    cmd_regs_stat.cnt_trunc_add = jobs_cnt_trunc_add;
  end

  // Stage 2 and 3 pulses are watched by the bound checker only
  logic unused_stage;
  assign unused_stage = ^{hh_dc_start, hh_dc_job, dc_back_start, dc_back_job, admit_resv};

endmodule
