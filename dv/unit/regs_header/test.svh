// Reset values, access types and decoding of every register in the generated map.
bit running = selected("regs_header");

localparam logic [1:0] AccessRw = 2'd0;
localparam logic [1:0] AccessRo = 2'd1;
localparam logic [1:0] AccessW1c = 2'd2;
localparam logic [1:0] AccessWo = 2'd3;

logic [31:0] data;
logic [31:0] value;
logic err;
bit mapped[logic [11:0]];
int file;

initial
  if (running) begin
    read_seed();
    reset_dut();
    // The unit leaves reset on the first edge after rst_ni rises (specification, Clocks and
    // resets), and a transfer started before that edge takes wait states.
    @(posedge clk);

    // RESET VALUES
    // Inputs are idle, so status registers read their documented reset value.
    for (int i = 0; i < EuRegCount; i++) begin
      mapped[EuRegOffset[i]] = 1'b1;
      apb_read(EuRegOffset[i], data, err);
      expect_eq({EuRegName[i], " read error"}, err, 0);
      expect_eq({EuRegName[i], " read cycles"}, last_access_cycles, 2);
      if (EuRegAccess[i] == AccessWo) begin
        expect_eq({EuRegName[i], " reads zero"}, data, 0);
      end else begin
        expect_eq({EuRegName[i], " reset value"}, data, EuRegReset[i]);
      end
    end

    // ACCESS TYPES
    for (int i = 0; i < EuRegCount; i++) begin
      value = $urandom;
      case (EuRegAccess[i])
        AccessRw: begin
          apb_write(EuRegOffset[i], value, err);
          expect_eq({EuRegName[i], " write error"}, err, 0);
          expect_eq({EuRegName[i], " write cycles"}, last_access_cycles, 2);
          apb_read(EuRegOffset[i], data, err);
          expect_eq({EuRegName[i], " read back"}, data,
                    value & EuRegWriteMask[i] & EuRegReadMask[i]);
          // Byte strobes: only byte 2 changes.
          apb_write(EuRegOffset[i], ~value, err, 4'b0100);
          apb_read(EuRegOffset[i], data, err);
          expect_eq({EuRegName[i], " byte strobe"}, data,
                    ((value & 32'hFF00_FFFF) | (~value & 32'h00FF_0000))
                  & EuRegWriteMask[i] & EuRegReadMask[i]);
        end
        AccessRo: begin
          apb_read(EuRegOffset[i], data, err);
          value = data;
          apb_write(EuRegOffset[i], ~data, err);
          expect_eq({EuRegName[i], " write refused"}, err, 1);
          apb_read(EuRegOffset[i], data, err);
          expect_eq({EuRegName[i], " unchanged by refused write"}, data, value);
        end
        AccessW1c: begin
          apb_write(EuRegOffset[i], 32'hFFFF_FFFF, err);
          expect_eq({EuRegName[i], " W1C write error"}, err, 0);
          apb_read(EuRegOffset[i], data, err);
          expect_eq({EuRegName[i], " W1C after clearing"}, data, 0);
        end
        default: begin
          apb_read(EuRegOffset[i], data, err);
          expect_eq({EuRegName[i], " write-only reads zero"}, data, 0);
        end
      endcase
    end

    // UNMAPPED ADDRESSES
    for (int address = 0; address < 4096; address += 4) begin
      if (!mapped.exists(12'(address))) begin
        apb_read(12'(address), data, err);
        expect_eq($sformatf("read of unmapped 0x%03h", address), err, 1);
        apb_write(12'(address), 32'h0, err);
        expect_eq($sformatf("write of unmapped 0x%03h", address), err, 1);
      end
    end

    // OFFSETS FOR THE C HEADER COMPARISON
    file = $fopen("svh_map.txt", "w");
    for (int i = 0; i < EuRegCount; i++) begin
      $fdisplay(file, "REG %s 0x%03h 0x%08h", EuRegName[i], EuRegOffset[i], EuRegReset[i]);
    end
    for (int rule_code = 0; rule_code < 16; rule_code++) begin
      $fdisplay(file, "RULE %s %0d", rule_e'(rule_code), rule_code);
    end
    for (int code = 0; code < 7; code++) begin
      $fdisplay(file, "STATUS %s %0d", status_e'(code), code);
    end
    for (int code = 0; code < NumTables; code++) begin
      $fdisplay(file, "TABLE %s %0d", table_e'(code), code);
    end
    $fdisplay(file, "IRQ JobDone %0d", IrqJobDone);
    $fdisplay(file, "IRQ NoDesc %0d", IrqNoDesc);
    $fdisplay(file, "IRQ Overrun %0d", IrqOverrun);
    $fdisplay(file, "IRQ CaptureGap %0d", IrqCaptureGap);
    $fdisplay(file, "IRQ Health %0d", IrqHealth);
    $fdisplay(file, "IRQ QueueFull %0d", IrqQueueFull);
    $fdisplay(file, "IRQ RingError %0d", IrqRingError);
    $fdisplay(file, "IRQ DescError %0d", IrqDescError);
    $fdisplay(file, "IRQ NoPost %0d", IrqNoPost);
    $fdisplay(file, "IRQ Commit %0d", IrqCommit);
    $fdisplay(file, "IRQ JobError %0d", IrqJobError);
    $fclose(file);

    finish();
  end
