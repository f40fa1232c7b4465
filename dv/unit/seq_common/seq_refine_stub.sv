// Stand-in for the refinement pass: takes a request and answers with planned times after a delay.
module seq_refine_stub
  import eu_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           abort_i,
    input  eu_job_t        job_i,
    input  logic           req_valid_i,
    output logic           req_ready_o,
    output logic           rsp_valid_o,
    output eu_refine_rsp_t rsp_o,
    output logic           busy_o
);

  int unsigned    ready_percent = 60;
  int unsigned    min_delay = 20;
  int unsigned    max_delay = 200;
  int unsigned    accepted = 0;
  int unsigned    answered = 0;
  int unsigned    aborts_seen = 0;

  // Answers in request order. Without a plan the pass returns the coarse times.
  refine_status_e plan_status        [$];
  time_t          plan_t_pre         [$];
  time_t          plan_t_post        [$];
  eu_job_t        requests           [$];  // the job record as the pass saw it

  eu_refine_rsp_t current;
  logic           abort_taken;
  int unsigned    countdown;
  logic           ready_roll;

  function automatic eu_refine_rsp_t next_answer(input eu_job_t job);
    eu_refine_rsp_t answer;
    if (plan_status.size() != 0) begin
      answer.status = plan_status.pop_front();
      answer.t_pre  = plan_t_pre.pop_front();
      answer.t_post = plan_t_post.pop_front();
    end else begin
      answer.status = RefineOk;
      answer.t_pre  = job.t_pre;
      answer.t_post = job.t_post;
    end
    return answer;
  endfunction

  assign req_ready_o = !busy_o && ready_roll && rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o      <= 1'b0;
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
      ready_roll  <= 1'b0;
      countdown   <= 0;
      current     <= '0;
      abort_taken <= 1'b0;
    end else begin
      rsp_valid_o <= 1'b0;
      ready_roll  <= ($urandom_range(99) < ready_percent);
      if (req_valid_i && req_ready_o) begin
        busy_o    <= 1'b1;
        countdown <= $urandom_range(max_delay, min_delay);
        accepted  <= accepted + 1;
        requests.push_back(job_i);
        current     <= next_answer(job_i);
        abort_taken <= 1'b0;
      end else if (busy_o) begin
        // an abort cuts the pass short, as the real unit drains its reads
        if (abort_i && !abort_taken) begin
          abort_taken <= 1'b1;
          aborts_seen <= aborts_seen + 1;
          if (current.status != RefineAxiError) current.status <= RefineAborted;
          if (countdown > 5) countdown <= 5;
        end else if (countdown == 0) begin
          busy_o      <= 1'b0;
          rsp_valid_o <= 1'b1;
          rsp_o       <= current;
          answered    <= answered + 1;
        end else begin
          countdown <= countdown - 1;
        end
      end
    end
  end

endmodule
