// Ordering checker for completions, memory hazards and the ring, from the AXI port alone.
module eu_tb_cpl_chk #(
    parameter type axi_req_t = eu_pkg::eu_axi_req_t,
    parameter type axi_rsp_t = eu_pkg::eu_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Data beats play no part in ordering.
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     irq_i
);
  import eu_pkg::*;

  localparam addr_t FrameSpan = addr_t'(FrameBytes);

  typedef enum int {
    KindOther,
    KindOutput,  // LLR, CIR, statistics and snapshot areas of one descriptor
    KindDesc,    // one descriptor entry
    KindRing
  } kind_e;

  typedef struct {
    addr_t low;
    addr_t high;  // inclusive
    kind_e kind;
    int    desc;
  } region_t;

  typedef struct {
    id_t   id;
    addr_t low;
    addr_t high;
    kind_e kind;
    int    desc;
  } burst_t;

  // SETTINGS
  region_t         regions              [$];
  addr_t           ring_base;
  int unsigned     ring_frames;
  bit              ring_set;

  // STATE
  burst_t          writes_open          [$];
  burst_t          reads_open           [$];
  int unsigned     ring_gen             [int unsigned];
  longint          job_seq_min;
  longint          job_seq_max;
  bit              job_seq_valid;

  int unsigned     errors;
  int unsigned     writebacks_issued;
  int unsigned     writebacks_done;
  int unsigned     writebacks_announced;
  int unsigned     irq_edges;
  longint unsigned ring_frames_read;
  longint unsigned cycle;
  logic            irq_q;

  initial begin
    errors = 0;
    writebacks_issued = 0;
    writebacks_done = 0;
    writebacks_announced = 0;
    irq_edges = 0;
    ring_frames_read = 0;
    ring_set = 1'b0;
    job_seq_valid = 1'b0;
    cycle = 0;
  end

  function automatic void fail(input string what);
    errors++;
    $error("cpl: %s", what);
  endfunction

  // CONFIGURATION FROM THE TEST
  function automatic void add_region(input addr_t base, input longint unsigned bytes,
                                     input kind_e kind, input int desc);
    region_t r;
    if (bytes == 0) return;
    r.low  = base;
    r.high = base + addr_t'(bytes) - 1;
    r.kind = kind;
    r.desc = desc;
    regions.push_back(r);
  endfunction

  function automatic void add_output(input int desc, input addr_t base,
                                     input longint unsigned bytes);
    add_region(base, bytes, KindOutput, desc);
  endfunction

  function automatic void add_descriptor(input int desc, input addr_t base,
                                         input longint unsigned bytes);
    add_region(base, bytes, KindDesc, desc);
  endfunction

  function automatic void set_ring(input addr_t base, input int unsigned log2_frames);
    ring_base   = base;
    ring_frames = 1 << log2_frames;
    ring_set    = 1'b1;
    add_region(base, longint'(ring_frames) * FrameBytes, KindRing, -1);
  endfunction

  // The testbench calls this when it sees the job-done cause in IRQ_STATUS.
  function automatic void job_done_irq();
    if (writebacks_done <= writebacks_announced) begin
      fail("job-done interrupt with no descriptor write-back acknowledged since the last one");
    end
    writebacks_announced = writebacks_done;
  endfunction

  // LOOKUP
  function automatic void classify(input addr_t low, input addr_t high, output kind_e kind,
                                   output int desc);
    kind = KindOther;
    desc = -1;
    foreach (regions[i]) begin
      if (low <= regions[i].high && high >= regions[i].low) begin
        kind = regions[i].kind;
        desc = regions[i].desc;
        return;
      end
    end
  endfunction

  function automatic bit overlaps(input burst_t a, input addr_t low, input addr_t high);
    return low <= a.high && high >= a.low;
  endfunction

  // RING GENERATIONS
  function automatic void ring_write(input addr_t low, input addr_t high);
    for (addr_t a = low; a <= high; a += FrameSpan) begin
      int unsigned slot = int'((a - ring_base) / FrameSpan);
      ring_gen[slot] = ring_gen.exists(slot) ? ring_gen[slot] + 1 : 1;
    end
  endfunction

  // Frames that one job reads must come from one pass of the writer. A frame that was
  // overwritten before it was read shows up as a sequence number one ring further on.
  function automatic void ring_read(input addr_t low, input addr_t high);
    for (addr_t a = low; a <= high; a += FrameSpan) begin
      int unsigned slot = int'((a - ring_base) / FrameSpan);
      longint seq;
      ring_frames_read++;
      if (!ring_gen.exists(slot)) begin
        fail($sformatf("ring frame %0d read before it was ever written", slot));
        continue;
      end
      seq = (longint'(ring_gen[slot]) - 1) * longint'(ring_frames) + longint'(slot);
      if (!job_seq_valid) begin
        job_seq_min   = seq;
        job_seq_max   = seq;
        job_seq_valid = 1'b1;
      end
      if (seq < job_seq_min) job_seq_min = seq;
      if (seq > job_seq_max) job_seq_max = seq;
      if (job_seq_max - job_seq_min >= longint'(ring_frames)) begin
        fail($sformatf("ring frame %0d was overwritten before its job read it", slot));
        job_seq_valid = 1'b0;
      end
    end
  endfunction

  // MONITOR
  initial
    forever begin
      burst_t b;
      kind_e  kind;
      int     desc;
      int     hit;
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        writes_open.delete();
        reads_open.delete();
        job_seq_valid = 1'b0;
        irq_q = 1'b0;
        continue;
      end
      cycle++;

      // write responses first, so a B and an AR in one cycle see the write as done
      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        hit = -1;
        foreach (writes_open[i]) begin
          if (writes_open[i].id == axi_rsp_i.b.id) begin
            hit = i;
            break;
          end
        end
        if (hit < 0) begin
          fail($sformatf("B for ID %0d with no open write", axi_rsp_i.b.id));
        end else begin
          if (writes_open[hit].kind == KindDesc) begin
            writebacks_done++;
          end
          writes_open.delete(hit);
        end
      end
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last) begin
        hit = -1;
        foreach (reads_open[i]) begin
          if (reads_open[i].id == axi_rsp_i.r.id) begin
            hit = i;
            break;
          end
        end
        if (hit >= 0) reads_open.delete(hit);
      end

      // write bursts
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        b.id   = axi_req_i.aw.id;
        b.low  = axi_req_i.aw.addr;
        b.high = axi_req_i.aw.addr + ((addr_t'(axi_req_i.aw.len) + 1) << 4) - 1;
        classify(b.low, b.high, kind, desc);
        b.kind = kind;
        b.desc = desc;
        foreach (reads_open[i]) begin
          if (overlaps(reads_open[i], b.low, b.high)) begin
            fail($sformatf("write to %h while a read of it is open", b.low));
          end
        end
        foreach (writes_open[i]) begin
          if (writes_open[i].id != b.id && overlaps(writes_open[i], b.low, b.high)) begin
            fail($sformatf("write to %h while another ID's write to it is open", b.low));
          end
        end
        if (kind == KindDesc) begin
          writebacks_issued++;
          foreach (writes_open[i]) begin
            if (writes_open[i].kind == KindOutput && writes_open[i].desc == desc) begin
              fail($sformatf(
                   "descriptor %0d written back before its output write to %h had its B",
                   desc,
                   writes_open[i].low
                   ));
            end
          end
          job_seq_valid = 1'b0;
        end
        if (kind == KindRing && ring_set) ring_write(b.low, b.high);
        writes_open.push_back(b);
      end

      // read bursts
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        b.id   = axi_req_i.ar.id;
        b.low  = axi_req_i.ar.addr;
        b.high = axi_req_i.ar.addr + ((addr_t'(axi_req_i.ar.len) + 1) << 4) - 1;
        classify(b.low, b.high, kind, desc);
        b.kind = kind;
        b.desc = desc;
        foreach (writes_open[i]) begin
          if (overlaps(writes_open[i], b.low, b.high)) begin
            fail($sformatf("read of %h while a write to it is open", b.low));
          end
        end
        if (kind == KindRing && ring_set && b.id == id_t'(MemRsRd)) ring_read(b.low, b.high);
        reads_open.push_back(b);
      end

      // interrupt edges
      if (irq_i && !irq_q) irq_edges++;
      irq_q = irq_i;
    end

endmodule
