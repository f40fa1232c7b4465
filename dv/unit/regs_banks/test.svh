// Table writes: bank protection by the active set, the pending set and queued jobs, limits.
bit running = selected("regs_banks");

localparam int TableWords[NumTables] = '{
    EuTblPreambleWords,
    EuTblPostambleWords,
    EuTblMapWords,
    EuTblDdcFirWords,
    EuTblRsProtoWords
};

// TABLE WRITE MONITOR
eu_tbl_wr_t seen[$];

always @(posedge clk)
  if (running) begin
    if (rst_n && tbl_wr.valid) begin
      seen.push_back(tbl_wr);
    end
  end

tb_mode_t        active_model;
tb_mode_t        pending_model;
bit              pending = 1'b0;
int              result;
int              rule;
logic     [31:0] data;

function automatic int bank_of(input tb_mode_t m, input int table_id);
  case (table_id)
    0: return m.pre_bank;
    1: return m.post_bank;
    2: return m.map_bank;
    3: return m.fir_bank;
    default: return m.rs_bank;
  endcase
endfunction

function automatic void set_bank(inout tb_mode_t m, input int table_id, input int bank);
  case (table_id)
    0: m.pre_bank = bank;
    1: m.post_bank = bank;
    2: m.map_bank = bank;
    3: m.fir_bank = bank;
    default: m.rs_bank = bank;
  endcase
endfunction

function automatic bit bank_busy(input int table_id, input int bank);
  if (bank_of(active_model, table_id) == bank) return 1'b1;
  if (pending && bank_of(pending_model, table_id) == bank) return 1'b1;
  return bank_use[table_id][bank];
endfunction

// Writes count words from index into a table and checks each outcome and pulse.
task automatic write_table(input string what, input int table_id, input int bank, input int index,
                           input int count, input bit want_error);
  logic err;
  logic [31:0] word;
  int next_index;
  write_ok(EuRegTblSel, put(
           put(
               put(
                   0, EuTblSelTableLsb, EuTblSelTableWidth, table_id
               ),
               EuTblSelBankLsb,
               EuTblSelBankWidth,
               bank
           ),
           EuTblSelIndexLsb,
           EuTblSelIndexWidth,
           index
           ));
  next_index = index;
  for (int i = 0; i < count; i++) begin
    word = $urandom;
    seen.delete();
    apb_write(EuRegTblData, word, err);
    @(negedge clk);
    expect_eq($sformatf("%s word %0d error", what, i), err, want_error);
    if (!want_error) begin
      expect_eq({what, " pulse count"}, seen.size(), 1);
      if (seen.size() == 1) begin
        expect_eq({what, " table"}, seen[0].table_id, table_id);
        expect_eq({what, " bank"}, seen[0].bank, bank);
        expect_eq({what, " index"}, seen[0].addr, next_index);
        expect_eq({what, " data"}, seen[0].data, word);
      end
      next_index++;
    end else begin
      expect_eq({what, " no pulse on refusal"}, seen.size(), 0);
    end
  end
  read_ok(EuRegTblSel, data);
  expect_eq({what, " index after writes"},
            (data >> EuTblSelIndexLsb) & ((1 << EuTblSelIndexWidth) - 1), next_index);
endtask

task automatic commit_mode(input tb_mode_t m, input bit apply_now);
  if (apply_now) begin
    set_ctrl(1'b0, 1'b0);
  end else begin
    set_ctrl(1'b0, 1'b1);
  end
  write_mode(m);
  commit(result, rule);
  expect_eq("bank commit accepted", rule, 0);
  if (apply_now) begin
    repeat (2) @(posedge clk);
    active_model = m;
    pending = 1'b0;
  end else begin
    pending_model = m;
    pending = 1'b1;
  end
endtask

tb_mode_t m;
int table_id;
int bank;
int index;

initial
  if (running) begin
    read_seed();
    reset_dut();
    active_model = legal_mode();

    // ACTIVE SET
    // Every table uses bank 0 after reset, so bank 0 is refused and bank 1 accepted.
    for (int t = 0; t < NumTables; t++) begin
      write_table($sformatf("table %0d active bank", t), t, 0, 0, 2, 1'b1);
      write_table($sformatf("table %0d free bank", t), t, 1, 0, 3, 1'b0);
    end

    // Swap every table to bank 1.
    m = legal_mode();
    for (int t = 0; t < NumTables; t++) set_bank(m, t, 1);
    commit_mode(m, 1'b1);
    for (int t = 0; t < NumTables; t++) begin
      write_table($sformatf("table %0d after swap, old bank", t), t, 0, 5, 2, 1'b0);
      write_table($sformatf("table %0d after swap, new bank", t), t, 1, 5, 1, 1'b1);
    end

    // QUEUED JOB
    bank_use[TblMap][0] = 1'b1;
    write_table("map bank 0 used by a job", TblMap, 0, 0, 2, 1'b1);
    write_table("preamble bank 0 with a map job", TblPreamble, 0, 0, 1, 1'b0);
    bank_use = '0;
    write_table("map bank 0 after the job", TblMap, 0, 0, 1, 1'b0);

    // PENDING SET
    m = active_model;
    set_bank(m, TblRsProto, 0);
    commit_mode(m, 1'b0);
    write_table("prototype bank 0 named by the pending set", TblRsProto, 0, 0, 1, 1'b1);
    boundary = 1'b1;
    repeat (2) @(posedge clk);
    boundary = 1'b0;
    active_model = pending_model;
    pending = 1'b0;
    write_table("prototype bank 1 after apply", TblRsProto, 1, 0, 1, 1'b0);
    write_table("prototype bank 0 after apply", TblRsProto, 0, 0, 1, 1'b1);

    // CHECK IN FLIGHT
    // TBL_DATA in the transfer right after COMMIT. The bank that the committed set selects is
    // refused while the checker runs, and a bank it does not select is written. The boundary is
    // held, so a granted write into the committed bank would meet the set as it becomes active.
    for (int target = 0; target < 2; target++) begin
      logic err;
      m = active_model;
      set_bank(m, TblPreamble, 1 - bank_of(active_model, TblPreamble));
      table_id = (target == 0) ? TblPreamble : TblPostamble;
      bank = 1 - bank_of(active_model, table_id);
      set_ctrl(1'b0, 1'b1);
      write_mode(m);
      write_ok(EuRegTblSel, put(
               put(
                   0, EuTblSelTableLsb, EuTblSelTableWidth, table_id
               ),
               EuTblSelBankLsb,
               EuTblSelBankWidth,
               bank
               ));
      boundary = 1'b1;
      seen.delete();
      write_ok(EuRegCommit, 32'h1 << EuCommitGoLsb);
      apb_write(EuRegTblData, 32'h5A5A_0000 + target, err);
      @(negedge clk);
      expect_eq($sformatf("TBL_DATA after COMMIT, target %0d, error", target), err, target == 0);
      expect_eq($sformatf("TBL_DATA after COMMIT, target %0d, pulses", target), seen.size(),
                target == 1);
      repeat (8) @(posedge clk);
      boundary = 1'b0;
      read_commit_status(result, rule);
      expect_eq($sformatf("commit with TBL_DATA, target %0d, applied", target), result,
                EuCommitApplied);
      active_model = m;
    end

    // LIMITS
    for (int t = 0; t < NumTables; t++) begin
      bank = 1 - bank_of(active_model, t);
      write_table($sformatf("table %0d last word", t), t, bank, TableWords[t] - 1, 1, 1'b0);
      write_table($sformatf("table %0d past the end", t), t, bank, TableWords[t], 1, 1'b1);
    end
    for (int t = NumTables; t < 8; t++) begin
      write_table($sformatf("unknown table %0d", t), t, 0, 0, 1, 1'b1);
    end
    begin
      logic err;
      bank = 1 - bank_of(active_model, TblMap);
      write_ok(EuRegTblSel, put(
               put(
                   0, EuTblSelTableLsb, EuTblSelTableWidth, TblMap
               ),
               EuTblSelBankLsb,
               EuTblSelBankWidth,
               bank
               ));
      apb_write(EuRegTblData, 32'h1234_5678, err, 4'b0011);
      expect_eq("partial strobe on TBL_DATA", err, 1);
    end

    // RANDOM
    for (int trial = 0; trial < 300; trial++) begin
      table_id = $urandom_range(0, NumTables - 1);
      bank = $urandom_range(0, 1);
      index = $urandom_range(0, TableWords[table_id] - 1);
      for (int t = 0; t < NumTables; t++) begin
        bank_use[t] = 2'($urandom_range(0, 3)) & 2'($urandom_range(0, 3));
      end
      write_table($sformatf("random trial %0d", trial), table_id, bank, index, 1, bank_busy(
                  table_id, bank));
      if ($urandom_range(0, 15) == 0) begin
        m = active_model;
        for (int t = 0; t < NumTables; t++) set_bank(m, t, $urandom_range(0, 1));
        bank_use = '0;
        commit_mode(m, 1'b1);
      end
    end

    finish();
  end
