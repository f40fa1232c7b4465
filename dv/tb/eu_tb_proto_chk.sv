// AXI4 and APB4 protocol checker on the ports of the receiver.
module eu_tb_proto_chk #(
    parameter type axi_req_t = eu_pkg::eu_axi_req_t,
    parameter type axi_rsp_t = eu_pkg::eu_axi_rsp_t,
    parameter type apb_req_t = eu_pkg::eu_apb_req_t,
    parameter type apb_rsp_t = eu_pkg::eu_apb_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i
);
  import eu_pkg::*;

  localparam int unsigned NumIds = 1 << IdWidth;

  int unsigned     errors;
  longint unsigned aw_count;
  longint unsigned w_count;
  longint unsigned ar_count;
  longint unsigned r_count;
  longint unsigned b_count;
  longint unsigned r_stall_cycles;  // R valid with R ready low
  longint unsigned w_stall_cycles;  // W valid with W ready low
  int unsigned     max_writes_open;
  int unsigned     max_reads_open;

  logic            aw_fire;
  logic            w_fire;
  logic            ar_fire;
  logic            r_fire;
  logic            b_fire;

  assign aw_fire = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_i.w_valid && axi_rsp_i.w_ready;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire  = axi_rsp_i.r_valid && axi_req_i.r_ready;
  assign b_fire  = axi_rsp_i.b_valid && axi_req_i.b_ready;

  // BURST SHAPE
  // ID, cache, protection and QoS fields are not constrained by the specification.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit legal_burst(input eu_axi_ax_t ax);
    logic [12:0] end_in_page;
    end_in_page = 13'(ax.addr[11:0]) + ((13'(ax.len) + 13'd1) << 4);
    return ax.burst == 2'b01 && ax.size == 3'd4 && ax.len <= 8'd15 && ax.addr[3:0] == 4'h0 &&
           end_in_page <= 13'h1000 && ax.lock == 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TRANSACTION TRACKING
  logic [7:0] aw_len_q[$];  // accepted AW lengths, in order
  int unsigned w_beats;  // beats of the W burst in progress
  int unsigned w_len_q[$];  // completed W bursts, beats
  int unsigned wr_open[NumIds];  // AW accepted, B not yet
  logic [7:0] rd_len_q[NumIds][$];  // AR lengths per ID, in order
  int unsigned rd_beats[NumIds];

  function automatic void fail(input string what);
    errors++;
    $error("proto: %s", what);
  endfunction

  function automatic int unsigned total(input int unsigned counts[NumIds]);
    int unsigned sum = 0;
    foreach (counts[i]) sum += counts[i];
    return sum;
  endfunction

  initial begin
    errors = 0;
    aw_count = 0;
    w_count = 0;
    ar_count = 0;
    r_count = 0;
    b_count = 0;
    r_stall_cycles = 0;
    w_stall_cycles = 0;
    max_writes_open = 0;
    max_reads_open = 0;
  end

  // A core reset is also the reset of both ends, so every open transaction is dropped.
  initial
    forever begin
      logic        [7:0] len;
      int unsigned       beats;
      int unsigned       reads_open;
      id_t               id;
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        aw_len_q.delete();
        w_len_q.delete();
        w_beats = 0;
        for (int i = 0; i < NumIds; i++) begin
          wr_open[i] = 0;
          rd_len_q[i].delete();
          rd_beats[i] = 0;
        end
      end else begin
        if (axi_rsp_i.r_valid && !axi_req_i.r_ready) r_stall_cycles++;
        if (axi_req_i.w_valid && !axi_rsp_i.w_ready) w_stall_cycles++;

        // write address and data
        if (aw_fire) begin
          aw_count++;
          if (!legal_burst(axi_req_i.aw)) begin
            fail($sformatf(
                 "illegal AW burst addr %h len %0d size %0d burst %0d",
                 axi_req_i.aw.addr,
                 axi_req_i.aw.len,
                 axi_req_i.aw.size,
                 axi_req_i.aw.burst
                 ));
          end
          if (axi_req_i.aw.id >= IdWidth'(NumMemPorts))
            fail($sformatf("AW ID %0d has no client", axi_req_i.aw.id));
          aw_len_q.push_back(axi_req_i.aw.len);
          wr_open[axi_req_i.aw.id]++;
        end
        if (w_fire) begin
          w_count++;
          w_beats++;
          if (axi_req_i.w.last) begin
            w_len_q.push_back(w_beats);
            w_beats = 0;
          end else if (w_beats > MaxBurst) begin
            fail("W burst longer than 16 beats without WLAST");
          end
        end
        while (aw_len_q.size() > 0 && w_len_q.size() > 0) begin
          len   = aw_len_q.pop_front();
          beats = w_len_q.pop_front();
          if (beats != int'(len) + 1) begin
            fail($sformatf("W burst of %0d beats against AW length %0d", beats, int'(len) + 1));
          end
        end

        // write response
        if (b_fire) begin
          b_count++;
          if (wr_open[axi_rsp_i.b.id] == 0)
            fail($sformatf("B for ID %0d with no open write", axi_rsp_i.b.id));
          else wr_open[axi_rsp_i.b.id]--;
        end

        // read address and data
        if (ar_fire) begin
          ar_count++;
          if (!legal_burst(axi_req_i.ar)) begin
            fail($sformatf(
                 "illegal AR burst addr %h len %0d size %0d burst %0d",
                 axi_req_i.ar.addr,
                 axi_req_i.ar.len,
                 axi_req_i.ar.size,
                 axi_req_i.ar.burst
                 ));
          end
          if (axi_req_i.ar.id >= IdWidth'(NumMemPorts))
            fail($sformatf("AR ID %0d has no client", axi_req_i.ar.id));
          rd_len_q[axi_req_i.ar.id].push_back(axi_req_i.ar.len);
        end
        if (r_fire) begin
          id = axi_rsp_i.r.id;
          r_count++;
          if (rd_len_q[id].size() == 0) begin
            fail($sformatf("R beat for ID %0d with no open read", id));
          end else begin
            rd_beats[id]++;
            if (axi_rsp_i.r.last != (rd_beats[id] == int'(rd_len_q[id][0]) + 1)) begin
              fail($sformatf("RLAST wrong on beat %0d of ID %0d", rd_beats[id], id));
            end
            if (axi_rsp_i.r.last) begin
              void'(rd_len_q[id].pop_front());
              rd_beats[id] = 0;
            end
          end
        end
        reads_open = 0;
        foreach (rd_len_q[i]) reads_open += rd_len_q[i].size();
        if (reads_open > max_reads_open) max_reads_open = reads_open;
        if (total(wr_open) > max_writes_open) max_writes_open = total(wr_open);
      end
    end

  // Open transactions at the end of a test mean a lost response or a missing W burst.
  function automatic int unsigned open_transactions();
    int unsigned count;
    count = total(wr_open) + aw_len_q.size() + w_len_q.size();
    foreach (rd_len_q[i]) count += rd_len_q[i].size();
    return count;
  endfunction

  // AXI HANDSHAKES
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else fail("AW dropped or changed before AWREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.w_valid && !axi_rsp_i.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else fail("W dropped or changed before WREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else fail("AR dropped or changed before ARREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.r_valid && !axi_req_i.r_ready |=> axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  ))
  else fail("R dropped or changed before RREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.b_valid && !axi_req_i.b_ready |=> axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  ))
  else fail("B dropped or changed before BREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_req_i.aw_valid,
        axi_req_i.w_valid,
        axi_req_i.ar_valid,
        axi_req_i.r_ready,
        axi_req_i.b_ready
      }
  ))
  else fail("AXI valid or ready unknown");

  // NOTHING ACCEPTED IN RESET
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid)
  else fail("AXI request raised while the core is in reset");
  assert property (@(posedge clk_i) !rst_ni && apb_req_i.psel && apb_req_i.penable |-> !apb_rsp_i.pready)
  else fail("APB transfer completed while the core is in reset");

  // APB
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else fail("APB setup phase not followed by an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !apb_rsp_i.pready |=>
                   apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ))
  else fail("APB request changed during wait states");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable |-> !$isunknown(
      apb_rsp_i.pready
  ))
  else fail("PREADY unknown in the access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && !apb_req_i.pwrite |->
                   !$isunknown(
      apb_rsp_i.prdata
  ) && !$isunknown(
      apb_rsp_i.pslverr
  ))
  else fail("PRDATA or PSLVERR unknown on a completed read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.pwrite |-> apb_req_i.pstrb == 4'h0)
  else fail("PSTRB not zero on a read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.psel |-> !$isunknown(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pprot}
  ))
  else fail("APB request unknown while selected");

endmodule
