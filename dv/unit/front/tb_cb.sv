module tb_cb;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned BankWords = Cfg.BankCodewords * Cfg.NumCh / Cfg.MatchElems;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned WatchdogCycles = 50_000;

  typedef logic [Cfg.AxiDataW-1:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  logic load_req_valid = 1'b0;
  logic [1:0] load_req_bank = '0;
  logic load_req_ready;
  logic land_valid = 1'b0;
  hd_land_t land = '0;
  word_t land_data = '0;
  logic verdict_valid = 1'b0;
  hd_verdict_t verdict = '0;
  hd_bank_state_e [Cfg.NumBanks-1:0] bank_state;
  logic use_inc = 1'b0;
  logic [1:0] use_inc_bank = '0;
  logic use_dec = 1'b0;
  logic [1:0] use_dec_bank = '0;
  logic rd_en = 1'b0;
  logic [1:0] rd_bank = '0;
  logic [BankAddrW-1:0] rd_addr = '0;
  word_t rd_data;
  logic rd_uncorr;
  hd_cb_fault_t fault;

  always #5 clk = !clk;

  hd_cb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .load_req_valid_i(load_req_valid),
      .load_req_bank_i (load_req_bank),
      .load_req_ready_o(load_req_ready),
      .land_valid_i    (land_valid),
      .land_i          (land),
      .land_data_i     (land_data),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .bank_state_o    (bank_state),
      .use_inc_i       (use_inc),
      .use_inc_bank_i  (use_inc_bank),
      .use_dec_i       (use_dec),
      .use_dec_bank_i  (use_dec_bank),
      .rd_en_i         (rd_en),
      .rd_bank_i       (rd_bank),
      .rd_addr_i       (rd_addr),
      .rd_data_o       (rd_data),
      .rd_uncorr_o     (rd_uncorr),
      .fault_o         (fault)
  );

  int errors = 0;
  int reads_checked = 0;
  int load_fails = 0;
  word_t model_mem[Cfg.NumBanks][BankWords];

  // read checker, data two cycles after the request
  logic [1:0] pending_valid = '0;
  word_t pending_data[2];

  always @(negedge clk) begin
    #2;
    if (pending_valid[1]) begin
      if (rd_data !== pending_data[1] || rd_uncorr !== 1'b0) begin
        $error("read data %h uncorr %0b, expected %h", rd_data, rd_uncorr, pending_data[1]);
        errors++;
      end
      reads_checked++;
    end
    pending_valid[1] = pending_valid[0];
    pending_data[1]  = pending_data[0];
    pending_valid[0] = rd_en;
    if (rd_en) pending_data[0] = model_mem[rd_bank][rd_addr];
  end

  always @(posedge clk) begin
    if (rst_n && fault.load_fail) load_fails++;
    if (rst_n && (fault.ecc_corr || fault.ecc_uncorr)) begin
      $error("ECC fault without SECDED");
      errors++;
    end
  end

  task automatic expect_state(int bank, hd_bank_state_e state, string what);
    if (bank_state[bank] !== state) begin
      $error("%s: bank %0d is %s, expected %s", what, bank, bank_state[bank].name(), state.name());
      errors++;
    end
  endtask

  task automatic use_pulse(bit inc, int inc_bank, bit dec, int dec_bank);
    use_inc = inc;
    use_inc_bank = 2'(inc_bank);
    use_dec = dec;
    use_dec_bank = 2'(dec_bank);
    @(negedge clk);
    use_inc = 1'b0;
    use_dec = 1'b0;
  endtask

  // request a load and wait for the grant, checking it never comes early
  task automatic request_load(int bank, int min_wait);
    int waited;
    load_req_valid = 1'b1;
    load_req_bank  = 2'(bank);
    @(negedge clk);
    expect_state(bank, BankInvalid, "after the request");
    waited = 0;
    #1;
    while (!load_req_ready) begin
      expect_state(bank, BankInvalid, "waiting for the grant");
      @(negedge clk);
      #1;
      waited++;
      if (waited > 1000) begin
        $error("load of bank %0d never granted", bank);
        errors++;
        break;
      end
    end
    if (waited < min_wait) begin
      $error("load of bank %0d granted after %0d cycles, in use for %0d", bank, waited, min_wait);
      errors++;
    end
    @(negedge clk);
    load_req_valid = 1'b0;
    expect_state(bank, BankLoading, "after the grant");
  endtask

  task automatic land_word(int stream, int bank, int addr, word_t data);
    land_valid = 1'b1;
    land = '{stream: 4'(stream), land: 2'(bank), addr: 10'(addr)};
    land_data = data;
    @(negedge clk);
    land_valid = 1'b0;
  endtask

  task automatic land_bank(int bank, bit update_model);
    for (int w = 0; w < BankWords; w++) begin
      word_t data;
      for (int k = 0; k < Cfg.AxiDataW / 32; k++) data[32*k+:32] = $urandom();
      land_word(StreamCodebook, bank, w, data);
      if (update_model) model_mem[bank][w] = data;
    end
  endtask

  task automatic send_verdict(int stream, int bank, hd_e2e_kind_e kind);
    verdict_valid = 1'b1;
    verdict = '{stream: 4'(stream), land: 2'(bank), kind: kind};
    @(negedge clk);
    verdict_valid = 1'b0;
  endtask

  task automatic read_bank(int bank);
    for (int w = 0; w < BankWords; w++) begin
      rd_en   = 1'b1;
      rd_bank = 2'(bank);
      rd_addr = BankAddrW'(w);
      @(negedge clk);
    end
    rd_en = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog expired");
    $finish;
  end

  initial begin
    int seed;
    int fails_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int b = 0; b < Cfg.NumBanks; b++) expect_state(b, BankInvalid, "after reset");

    // clean loads of banks 0 and 1
    request_load(0, 0);
    land_bank(0, 1);
    land_word(StreamSnap0, 0, 3, '1);
    land_word(StreamDesc0, 0, 4, '1);
    send_verdict(StreamSnap0, 0, E2eCrc);
    expect_state(0, BankLoading, "verdict of another stream");
    send_verdict(StreamCodebook, 0, E2eOk);
    expect_state(0, BankValid, "good verdict");
    request_load(1, 0);
    land_bank(1, 1);
    send_verdict(StreamCodebook, 1, E2eOk);
    expect_state(1, BankValid, "good verdict");
    read_bank(0);
    read_bank(1);

    // landing writes that must not reach a bank
    land_word(StreamCodebook, 1, 5, '1);
    land_word(StreamDesc0, 0, 3, '1);
    land_word(StreamSnap0, 1, 7, '1);
    send_verdict(StreamCodebook, 1, E2eCrc);
    expect_state(1, BankValid, "verdict for a bank that is not loading");
    read_bank(0);
    read_bank(1);
    if (load_fails != 0) begin
      $error("load failure without a loading bank");
      errors++;
    end

    // a load waits for the jobs holding the bank, which still read it
    use_pulse(1, 0, 0, 0);
    use_pulse(1, 0, 0, 0);
    use_pulse(1, 1, 0, 0);
    use_pulse(1, 1, 1, 1);
    fork
      request_load(0, 30);
      begin
        read_bank(0);
        repeat (10) @(negedge clk);
        use_pulse(0, 0, 1, 0);
        repeat (10) @(negedge clk);
        use_pulse(1, 1, 1, 0);
      end
    join
    fails_before = load_fails;
    land_bank(0, 0);
    send_verdict(StreamCodebook, 0, E2eCrc);
    expect_state(0, BankInvalid, "failed verdict");
    @(negedge clk);
    if (load_fails != fails_before + 1) begin
      $error("failed load raised %0d load faults", load_fails - fails_before);
      errors++;
    end

    // an admission in the request cycle is counted before the grant
    use_pulse(0, 0, 1, 1);
    use_pulse(0, 0, 1, 1);
    fork
      request_load(1, 5);
      begin
        use_pulse(1, 1, 0, 0);
        repeat (4) @(negedge clk);
        use_pulse(0, 0, 1, 1);
      end
    join
    land_bank(1, 1);
    send_verdict(StreamCodebook, 1, E2eOk);
    expect_state(1, BankValid, "good verdict");
    read_bank(1);

    // engine clear aborts a load and drops the counts, VALID banks stay VALID
    request_load(0, 0);
    use_pulse(1, 1, 0, 0);
    use_pulse(1, 1, 0, 0);
    land_word(StreamCodebook, 0, 0, '0);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_state(0, BankInvalid, "clear during a load");
    expect_state(1, BankValid, "clear");
    send_verdict(StreamCodebook, 0, E2eOk);
    expect_state(0, BankInvalid, "verdict after an aborted load");
    request_load(1, 0);
    land_bank(1, 1);
    send_verdict(StreamCodebook, 1, E2eOk);
    request_load(0, 0);
    land_bank(0, 1);
    send_verdict(StreamCodebook, 0, E2eOk);
    expect_state(0, BankValid, "reload after clear");
    read_bank(0);
    read_bank(1);
    repeat (5) @(negedge clk);

    if (errors == 0 && reads_checked > 0) begin
      $display("PASS tb_cb: %0d reads, %0d load failures", reads_checked, load_fails);
    end else begin
      $error("FAIL tb_cb: %0d errors, %0d reads", errors, reads_checked);
    end
    $finish;
  end

endmodule
