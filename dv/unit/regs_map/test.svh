// Subcarrier map read ports against the words written over APB.
bit running = selected("regs_map");

localparam int Subcarriers = EuTblMapWords * 8;

logic [3:0] expected_map[2][Subcarriers];

// Fills one bank with random entries through TBL_SEL and TBL_DATA.
task automatic load_bank(input int bank);
  logic [31:0] word;
  write_ok(
      EuRegTblSel, put(
      put(0, EuTblSelTableLsb, EuTblSelTableWidth, TblMap), EuTblSelBankLsb, EuTblSelBankWidth, bank
      ));
  for (int w = 0; w < EuTblMapWords; w++) begin
    word = $urandom;
    for (int k = 0; k < 8; k++) begin
      expected_map[bank][8*w+k] = word[4*k+:4];
    end
    write_ok(EuRegTblData, word);
  end
endtask

// Rewrites random words of one bank, each through its own TBL_SEL write.
task automatic scatter_bank(input int bank, input int count);
  logic [31:0] word;
  logic [31:0] select;
  int          w;
  for (int i = 0; i < count; i++) begin
    w = $urandom_range(0, EuTblMapWords - 1);
    word = $urandom;
    select = put(0, EuTblSelTableLsb, EuTblSelTableWidth, TblMap);
    select = put(select, EuTblSelBankLsb, EuTblSelBankWidth, bank);
    select = put(select, EuTblSelIndexLsb, EuTblSelIndexWidth, w);
    write_ok(EuRegTblSel, select);
    for (int k = 0; k < 8; k++) begin
      expected_map[bank][8*w+k] = word[4*k+:4];
    end
    write_ok(EuRegTblData, word);
  end
endtask

// READ PORT CHECKERS
typedef struct {
  bit valid;
  int bank;
  int index;
} request_t;

request_t last_a = '{0, 0, 0};
request_t last_b = '{0, 0, 0};
int       reads_checked = 0;

always @(posedge clk)
  if (running) begin
    if (rst_n) begin
      expect_eq("port a valid one cycle after its request", map_rsp_a.valid, last_a.valid);
      expect_eq("port b valid one cycle after its request", map_rsp_b.valid, last_b.valid);
      if (last_a.valid && map_rsp_a.valid) begin
        expect_eq($sformatf("port a bank %0d entry %0d", last_a.bank, last_a.index),
                  map_rsp_a.entry, expected_map[last_a.bank][last_a.index]);
        reads_checked++;
      end
      if (last_b.valid && map_rsp_b.valid) begin
        expect_eq($sformatf("port b bank %0d entry %0d", last_b.bank, last_b.index),
                  map_rsp_b.entry, expected_map[last_b.bank][last_b.index]);
        reads_checked++;
      end
      last_a <= '{map_req_a.valid, map_req_a.bank, map_req_a.index};
      last_b <= '{map_req_b.valid, map_req_b.bank, map_req_b.index};
    end
  end

bit loading = 1;

// Reads of one bank on both ports in every cycle until the loading flag drops.
task automatic read_bank_while_loading(input int bank);
  while (loading) begin
    @(negedge clk);
    map_req_a = '{valid: 1'b1, bank: 1'(bank), index: 13'($urandom_range(0, Subcarriers - 1))};
    map_req_b = '{valid: 1'b1, bank: 1'(bank), index: 13'($urandom_range(0, Subcarriers - 1))};
  end
  @(negedge clk);
  map_req_a = '0;
  map_req_b = '0;
  repeat (2) @(negedge clk);
endtask

task automatic drive_reads(input int cycles, input int mode_select);
  for (int i = 0; i < cycles; i++) begin
    @(negedge clk);
    map_req_a.valid = (mode_select == 0) ? 1'b1 : 1'($urandom_range(0, 1));
    map_req_a.bank = 1'($urandom_range(0, 1));
    map_req_a.index = 13'($urandom_range(0, Subcarriers - 1));
    map_req_b.valid = (mode_select == 0) ? 1'b1 : 1'($urandom_range(0, 1));
    map_req_b.bank = (mode_select == 2) ? map_req_a.bank : 1'($urandom_range(0, 1));
    map_req_b.index = (mode_select == 2) ? map_req_a.index :
        13'($urandom_range(0, Subcarriers - 1));
  end
  @(negedge clk);
  map_req_a = '0;
  map_req_b = '0;
  repeat (2) @(negedge clk);
endtask

tb_mode_t m;
int       result;
int       rule;

initial
  if (running) begin
    read_seed();
    reset_dut();

    // Bank 1 is free after reset, then the active set moves to bank 1 to free bank 0.
    load_bank(1);
    set_ctrl(1'b0, 1'b0);
    m = legal_mode();
    m.map_bank = 1;
    write_mode(m);
    commit(result, rule);
    expect_eq("map bank swap accepted", rule, 0);
    repeat (2) @(posedge clk);

    // Bank 0 is loaded, in order and then at scattered words, while both ports read the
    // active bank 1 in every cycle, so the merged writes must leave those reads alone.
    fork
      begin
        load_bank(0);
        scatter_bank(0, 200);
        loading = 0;
      end
      read_bank_while_loading(1);
    join

    // Every entry of both banks in order on both ports.
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < Subcarriers; index++) begin
        @(negedge clk);
        map_req_a = '{valid: 1'b1, bank: 1'(bank), index: 13'(index)};
        map_req_b = '{valid: 1'b1, bank: 1'(1 - bank), index: 13'(Subcarriers - 1 - index)};
      end
    end
    @(negedge clk);
    map_req_a = '0;
    map_req_b = '0;
    repeat (2) @(negedge clk);

    drive_reads(3000, 0);
    drive_reads(3000, 1);
    drive_reads(1000, 2);

    expect_eq("reads compared", reads_checked > 2 * 2 * Subcarriers, 1);
    finish();
  end
