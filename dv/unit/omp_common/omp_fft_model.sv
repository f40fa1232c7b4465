// Behavioral FFT client port in real arithmetic, for unit tests without the engine.
module omp_fft_model #(
    parameter int unsigned ReadyPercent = 85,
    parameter int unsigned ValidPercent = 85,
    parameter int unsigned Latency      = 40
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  eu_pkg::eu_fft_req_t req_i,
    output eu_pkg::eu_fft_rsp_t rsp_o
);
  import eu_pkg::*;

  localparam real Pi = 3.14159265358979323846;

  typedef enum int {
    Idle,
    Load,
    Wait,
    Unload
  } model_state_e;

  model_state_e state;
  int    points;
  int    count;
  int    wait_count;
  bit    inverse;
  real   data_re[];
  real   data_im[];
  int    out_re[];
  int    out_im[];
  int    out_exp;
  bit    in_ready;
  bit    out_valid;
  int unsigned rng;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);
    if (rng == 0) rng = 1;
  end

  // Radix-2 transform in place, bit-reversed input order.
  task automatic transform();
    int  log2n;
    real sign;
    log2n = $clog2(points);
    sign  = inverse ? 1.0 : -1.0;
    for (int i = 0; i < points; i++) begin
      int j;
      j = 0;
      for (int b = 0; b < log2n; b++) if (i & (1 << b)) j |= 1 << (log2n - 1 - b);
      if (j > i) begin
        real t;
        t = data_re[i];
        data_re[i] = data_re[j];
        data_re[j] = t;
        t = data_im[i];
        data_im[i] = data_im[j];
        data_im[j] = t;
      end
    end
    for (int size = 2; size <= points; size *= 2) begin
      for (int start = 0; start < points; start += size) begin
        for (int k = 0; k < size / 2; k++) begin
          real wr, wi, ar, ai, br, bi, tr, ti;
          wr = $cos(2.0 * Pi * k / size);
          wi = sign * $sin(2.0 * Pi * k / size);
          ar = data_re[start+k];
          ai = data_im[start+k];
          br = data_re[start+k+size/2];
          bi = data_im[start+k+size/2];
          tr = br * wr - bi * wi;
          ti = br * wi + bi * wr;
          data_re[start+k] = ar + tr;
          data_im[start+k] = ai + ti;
          data_re[start+k+size/2] = ar - tr;
          data_im[start+k+size/2] = ai - ti;
        end
      end
    end
  endtask

  // Block exponent so that every output fits in 18 bits.
  task automatic quantize();
    real peak;
    real scale;
    peak = 0.0;
    for (int i = 0; i < points; i++) begin
      if (data_re[i] > peak) peak = data_re[i];
      if (-data_re[i] > peak) peak = -data_re[i];
      if (data_im[i] > peak) peak = data_im[i];
      if (-data_im[i] > peak) peak = -data_im[i];
    end
    out_exp = -20;
    while (peak * (2.0 ** (-out_exp)) > 131071.0) out_exp++;
    scale  = 2.0 ** (-out_exp);
    out_re = new[points];
    out_im = new[points];
    for (int i = 0; i < points; i++) begin
      out_re[i] = $rtoi($floor(data_re[i] * scale + 0.5));
      out_im[i] = $rtoi($floor(data_im[i] * scale + 0.5));
    end
  endtask

  always_comb begin
    rsp_o           = '0;
    rsp_o.cmd_ready = (state == Idle) && rst_ni;
    rsp_o.in_ready  = (state == Load) && in_ready;
    rsp_o.out_valid = (state == Unload) && out_valid;
    if (state == Unload) begin
      rsp_o.out_data.re = 18'(out_re[count]);
      rsp_o.out_data.im = 18'(out_im[count]);
      rsp_o.out_last    = (count == points - 1);
      rsp_o.out_exp     = 7'(out_exp);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state     <= Idle;
      in_ready  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      in_ready  <= (next_random() % 100) < ReadyPercent;
      out_valid <= (next_random() % 100) < ValidPercent;
      case (state)
        Idle: begin
          if (req_i.cmd_valid) begin
            points  = 1 << req_i.cmd_log2n;
            inverse = req_i.cmd_inverse;
            data_re = new[points];
            data_im = new[points];
            count   = 0;
            state <= Load;
          end
        end
        Load: begin
          if (req_i.in_valid && in_ready) begin
            data_re[count] = real'(req_i.in_data.re);
            data_im[count] = real'(req_i.in_data.im);
            count = count + 1;
            if (count == points) begin
              transform();
              quantize();
              wait_count = Latency;
              state <= Wait;
            end
          end
        end
        Wait: begin
          wait_count = wait_count - 1;
          if (wait_count == 0) begin
            count = 0;
            state <= Unload;
          end
        end
        Unload: begin
          if (out_valid && req_i.out_ready) begin
            if (count == points - 1) state <= Idle;
            else count = count + 1;
          end
        end
        default: state <= Idle;
      endcase
    end
  end

endmodule
