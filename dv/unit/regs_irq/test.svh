// Interrupt status, enable, W1C, event against clear, and the CTRL strobes.
bit       running = selected("regs_irq");

// BUS-LEVEL INTERRUPT MODEL
// Follows IRQ_STATUS and IRQ_ENABLE from the events and the completed APB writes.
irq_vec_t model_status = '0;
irq_vec_t model_enable = '0;
logic     model_irq = 1'b0;
bit       model_live = 1'b0;
int       irq_checks = 0;

always @(posedge clk)
  if (running) begin
    irq_vec_t clear;
    clear = '0;
    if (!rst_n) begin
      model_status <= '0;
      model_enable <= '0;
      model_irq    <= 1'b0;
    end else begin
      if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready && !apb_rsp.pslverr) begin
        if (apb_req.paddr == EuRegIrqStatus && apb_req.pstrb[0]) clear[7:0] = apb_req.pwdata[7:0];
        if (apb_req.paddr == EuRegIrqStatus && apb_req.pstrb[1])
          clear[NumIrq-1:8] = apb_req.pwdata[NumIrq-1:8];
        if (apb_req.paddr == EuRegIrqEnable) model_enable <= apb_req.pwdata[NumIrq-1:0];
      end
      model_status <= (model_status & ~clear) | irq_events;
      model_irq    <= |(model_status & model_enable);
      if (model_live) begin
        irq_checks++;
        expect_eq("irq_o against the model", irq, model_irq);
      end
    end
  end

// CTRL STROBE MONITOR
int abort_pulses = 0;
int clear_pulses = 0;

always @(posedge clk)
  if (running) begin
    if (rst_n && abort) abort_pulses++;
    if (rst_n && desc_clear) clear_pulses++;
  end

// Raises bit in the cycle where the next IRQ_STATUS write completes.
bit collide_armed = 1'b0;
int collide_bit = 0;

always @(negedge clk)
  if (running) begin
    #3;
    if (collide_armed && apb_req.psel && apb_req.penable && apb_req.pwrite
      && apb_req.paddr == EuRegIrqStatus && apb_rsp.pready) begin
      irq_events[collide_bit] = 1'b1;
      collide_armed = 1'b0;
      @(negedge clk);
      irq_events = '0;
    end
  end

task automatic pulse_events(input irq_vec_t bits);
  @(negedge clk);
  irq_events = bits;
  @(negedge clk);
  irq_events = '0;
endtask

logic [31:0] data;
irq_vec_t    bits;

initial
  if (running) begin
    read_seed();
    reset_dut();
    @(negedge clk);
    model_live = 1'b1;

    // SET, ENABLE AND CLEAR
    for (int b = 0; b < NumIrq; b++) begin
      pulse_events(irq_vec_t'(1) << b);
      read_expect($sformatf("IRQ_STATUS after event %0d", b), EuRegIrqStatus, 32'(1) << b);
      read_expect("IRQ_PENDING with nothing enabled", EuRegIrqPending, 0);
      expect_eq("irq_o with nothing enabled", irq, 0);
      write_ok(EuRegIrqEnable, 32'(1) << b);
      @(negedge clk);
      expect_eq($sformatf("irq_o with bit %0d enabled", b), irq, 1);
      read_expect("IRQ_PENDING enabled", EuRegIrqPending, 32'(1) << b);
      write_ok(EuRegIrqStatus, 32'(1) << b);
      read_expect("IRQ_STATUS after W1C", EuRegIrqStatus, 0);
      @(negedge clk);
      expect_eq("irq_o after W1C", irq, 0);
    end

    // W1C CLEARS ONLY THE ONES WRITTEN
    write_ok(EuRegIrqEnable, '1);
    pulse_events(irq_vec_t'(11'h5A5));
    write_ok(EuRegIrqStatus, 32'h0000_0005);
    read_expect("partial W1C", EuRegIrqStatus, 32'h5A0);
    write_ok(EuRegIrqStatus, 32'h0000_0000);
    read_expect("W1C of zero", EuRegIrqStatus, 32'h5A0);
    write_ok(EuRegIrqStatus, 32'hFFFF_FFFF);
    read_expect("W1C of all ones", EuRegIrqStatus, 0);

    // EVENT AND CLEAR IN THE SAME CYCLE
    for (int b = 0; b < NumIrq; b++) begin
      pulse_events(irq_vec_t'(1) << b);
      collide_bit   = b;
      collide_armed = 1'b1;
      write_ok(EuRegIrqStatus, 32'(1) << b);
      expect_eq("collision was staged", collide_armed, 0);
      read_expect($sformatf("event %0d wins over its clear", b), EuRegIrqStatus, 32'(1) << b);
      write_ok(EuRegIrqStatus, 32'(1) << b);
      read_expect("cleared afterwards", EuRegIrqStatus, 0);
    end

    // RANDOM TRAFFIC AGAINST THE MODEL
    for (int trial = 0; trial < 400; trial++) begin
      case ($urandom_range(
          0, 3
      ))
        0: pulse_events(irq_vec_t'($urandom) & irq_vec_t'($urandom));
        1: write_ok(EuRegIrqStatus, $urandom);
        2: write_ok(EuRegIrqEnable, $urandom);
        default: begin
          read_ok(EuRegIrqStatus, data);
          expect_eq("IRQ_STATUS against the model", data, 32'(model_status));
          read_ok(EuRegIrqPending, data);
          expect_eq("IRQ_PENDING against the model", data, 32'(model_status & model_enable));
        end
      endcase
    end
    expect_eq("irq_o compared every cycle", irq_checks > 1000, 1);

    // ABORT AND DESC_CLEAR STROBES
    model_live = 1'b0;
    write_ok(EuRegIrqStatus, '1);
    abort_pulses = 0;
    clear_pulses = 0;
    write_ok(EuRegCtrl, 32'(1) << EuCtrlAbortLsb);
    repeat (3) @(posedge clk);
    expect_eq("one abort pulse", abort_pulses, 1);
    expect_eq("no descriptor clear with abort", clear_pulses, 0);
    read_expect("ABORT reads zero", EuRegCtrl, 0);

    pulse_events(irq_vec_t'(1) << IrqDescError);
    read_ok(EuRegStatus, data);
    expect_eq("STATUS.DESC_ERROR after the event", data[EuStatusDescErrorLsb], 1);
    write_ok(EuRegCtrl, (32'(1) << EuCtrlDescClearLsb) | (32'(1) << EuCtrlCaptureEnLsb));
    repeat (3) @(posedge clk);
    expect_eq("one descriptor clear pulse", clear_pulses, 1);
    expect_eq("capture enable written with the strobe", capture_en, 1);
    read_ok(EuRegStatus, data);
    expect_eq("STATUS.DESC_ERROR cleared", data[EuStatusDescErrorLsb], 0);
    expect_eq("abort pulses unchanged", abort_pulses, 1);

    finish();
  end
