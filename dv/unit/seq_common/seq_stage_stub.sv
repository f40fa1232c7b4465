// Stand-in for one packet stage: takes block commands and reports done after a random delay.
module seq_stage_stub
  import eu_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         abort_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  eu_blk_cmd_t  cmd_i,
    output logic         done_valid_o,
    output eu_blk_done_t done_o,
    output logic         busy_o
);

  int unsigned min_delay = 1;
  int unsigned max_delay = 20;
  int unsigned ready_percent = 70;
  bit          error_enable = 1'b0;
  job_tag_t    error_tag = '0;
  int unsigned error_blk = 0;
  int unsigned accepted = 0;

  eu_blk_cmd_t current;
  int unsigned countdown;
  logic        ready_roll;

  assign cmd_ready_o = !busy_o && ready_roll && rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o       <= 1'b0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
      ready_roll   <= 1'b0;
      countdown    <= 0;
      current      <= '0;
    end else begin
      done_valid_o <= 1'b0;
      ready_roll   <= ($urandom_range(99) < ready_percent);
      if (cmd_valid_i && cmd_ready_o) begin
        busy_o    <= 1'b1;
        current   <= cmd_i;
        countdown <= $urandom_range(max_delay, min_delay);
        accepted  <= accepted + 1;
      end else if (busy_o) begin
        // an abort shortens the work to a short drain
        if (countdown == 0) begin
          busy_o <= 1'b0;
          done_valid_o <= 1'b1;
          done_o.tag <= current.tag;
          done_o.blk <= current.blk;
          done_o.slot <= current.slot;
          done_o.axi_error <= error_enable && current.tag == error_tag
                              && 32'(current.blk) == error_blk;
        end else if (abort_i && countdown > 3) begin
          countdown <= 3;
        end else begin
          countdown <= countdown - 1;
        end
      end
    end
  end

endmodule
