// Commit flow: accepted, applied at a boundary or at once, replaced while pending, refused.
bit running = selected("regs_commit");

tb_mode_t first;
tb_mode_t second;
tb_mode_t third;
tb_mode_t broken;
int result;
int rule;
logic [31:0] data;

task automatic expect_status(input string what, input int want_result, input int want_rule);
  read_commit_status(result, rule);
  expect_eq({what, " result"}, result, want_result);
  expect_eq({what, " rule"}, rule, want_rule);
endtask

task automatic expect_irq_commit(input string what, input bit want);
  read_ok(EuRegIrqStatus, data);
  expect_eq(what, data[IrqCommit], want);
  if (data[IrqCommit]) begin
    write_ok(EuRegIrqStatus, 32'h1 << IrqCommit);
  end
endtask

// Issues writes with the setup phase of each in the cycle after the previous completes.
task automatic back_to_back(input logic [11:0] addresses[3], input logic [31:0] values[3]);
  for (int i = 0; i < 3; i++) begin
    @(negedge clk);
    apb_req = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: 1'b1,
        paddr: addresses[i],
        pwdata: values[i],
        pstrb: 4'hF,
        pprot: 3'b000
    };
    @(negedge clk);
    apb_req.penable = 1'b1;
    #4;
    expect_eq("burst write waits one cycle", apb_rsp.pready, 0);
    @(negedge clk);
    #4;
    expect_eq("burst write completes in its second access cycle", apb_rsp.pready, 1);
    expect_eq("burst write error", apb_rsp.pslverr, 0);
    @(posedge clk);
  end
  @(negedge clk);
  apb_req = '0;
endtask

initial
  if (running) begin
    read_seed();
    reset_dut();

    // RESET STATE
    expect_status("after reset", EuCommitNone, 0);
    expect_active("reset", legal_mode());

    // APPLIED AT A BOUNDARY
    // Detection on and a packet open, so the set must wait for boundary_i.
    set_ctrl(1'b0, 1'b1);
    boundary = 1'b0;
    first = legal_mode();
    first.nco_word = 64'h3000_0000;
    first.pre_len = 2048;
    first.pilot_count = 64;
    first.s_max = 12;
    first.cfo_start = 'h1234;
    first.llr_gain = 'h0234;
    first.job_watchdog = 64'h8000_0001;
    first.sweep_delay = 64'hFFFF_F000;
    write_mode(first);
    commit(result, rule);
    expect_eq("accepted commit result", result, EuCommitPending);
    expect_eq("accepted commit rule", rule, 0);
    read_ok(EuRegStatus, data);
    expect_eq("STATUS.COMMIT_PENDING while waiting", data[EuStatusCommitPendingLsb], 1);
    repeat (20) @(posedge clk);
    expect_active("still old set before the boundary", legal_mode());
    expect_irq_commit("no IrqCommit before apply", 1'b0);

    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
    @(negedge clk);
    expect_active("after one boundary cycle", first);
    expect_status("applied", EuCommitApplied, 0);
    read_ok(EuRegStatus, data);
    expect_eq("STATUS.COMMIT_PENDING after apply", data[EuStatusCommitPendingLsb], 0);
    expect_irq_commit("IrqCommit on apply", 1'b1);
    read_ok(EuActiveDelta + EuRegNcoWord, data);
    expect_eq("ACTIVE_NCO_WORD", data, first.nco_word);
    read_ok(EuActiveDelta + EuRegPilotCount, data);
    expect_eq("ACTIVE_PILOT_COUNT", data, first.pilot_count);

    // APPLIED AT ONCE WITH DETECTION DISABLED
    set_ctrl(1'b0, 1'b0);
    second = first;
    second.nco_word = 64'h2800_0000;
    second.lg = 200;
    second.lpc = 100;
    write_mode(second);
    commit(result, rule);
    // The status read after the commit may already see the applied set.
    if (result == EuCommitPending) begin
      read_commit_status(result, rule);
    end
    expect_eq("commit with detection off", result, EuCommitApplied);
    expect_active("applied at once", second);
    expect_irq_commit("IrqCommit on immediate apply", 1'b1);

    // COMMIT WHILE PENDING REPLACES THE PENDING SET
    set_ctrl(1'b0, 1'b1);
    third = second;
    third.nco_word = 64'h2A00_0000;
    write_mode(third);
    commit(result, rule);
    expect_eq("first pending", result, EuCommitPending);
    third.nco_word = 64'h2B00_0000;
    third.pilot_k0 = 0;
    write_mode(third);
    commit(result, rule);
    expect_eq("second pending", result, EuCommitPending);
    expect_active("nothing applied yet", second);

    // A REFUSED COMMIT KEEPS THE PENDING SET AND THE SHADOW
    broken = third;
    broken.pilot_count = 4096;
    write_mode(broken);
    commit(result, rule);
    expect_eq("refused result", result, EuCommitRefused);
    expect_eq("refused rule", rule, RulePilots);
    expect_irq_commit("IrqCommit on refusal", 1'b1);
    read_ok(EuRegPilotCount, data);
    expect_eq("shadow kept after refusal", data, 4096);
    read_ok(EuRegStatus, data);
    expect_eq("earlier set still pending", data[EuStatusCommitPendingLsb], 1);

    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
    @(negedge clk);
    expect_active("replacement set applied", third);
    expect_status("applied after refusal", EuCommitApplied, 0);

    // REFUSED WITH NOTHING PENDING LEAVES THE ACTIVE SET
    write_mode(broken);
    commit(result, rule);
    expect_eq("refusal with nothing pending", result, EuCommitRefused);
    boundary = 1'b1;
    repeat (4) @(posedge clk);
    boundary = 1'b0;
    expect_active("active set unchanged by refusal", third);
    read_ok(EuRegStatus, data);
    expect_eq("nothing pending after refusal", data[EuStatusCommitPendingLsb], 0);

    // BACK-TO-BACK TRANSFERS
    // COMMIT, a shadow write that breaks the packet rule and a second COMMIT with no idle
    // cycle between them. The first checker run must see the shadow before the write.
    set_ctrl(1'b0, 1'b1);
    write_mode(second);
    back_to_back('{EuRegCommit, EuRegLNom, EuRegCommit}, '{32'h1, 32'(second.d0), 32'h1});
    repeat (6) @(posedge clk);
    expect_status("second commit of the burst", EuCommitRefused, RulePacket);
    read_ok(EuRegStatus, data);
    expect_eq("first commit of the burst still pending", data[EuStatusCommitPendingLsb], 1);
    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
    @(negedge clk);
    expect_active("set from before the burst write", second);

    // BACK TO A LEGAL SHADOW, APPLIED BY A LONG BOUNDARY
    write_mode(first);
    boundary = 1'b1;
    commit(result, rule);
    repeat (2) @(posedge clk);
    expect_active("applied while boundary held high", first);

    finish();
  end
