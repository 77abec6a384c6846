module tb_cb;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned BankWords = Cfg.BankCodewords * Cfg.NumCh / Cfg.MatchElems;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned LaneW = 32;
  localparam int unsigned LaneCheckW = 7;
  localparam int unsigned CodeW = LaneW + LaneCheckW;
  localparam int unsigned Lanes = Cfg.AxiDataW / LaneW;
  localparam int unsigned RamW = Cfg.AxiDataW + Lanes * LaneCheckW;
  localparam int unsigned Latency = CbReadLatency;

  typedef logic [Cfg.AxiDataW-1:0] word_t;
  typedef logic [RamW-1:0] ram_word_t;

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
  logic wuse_dec = 1'b0;
  logic [1:0] wuse_dec_bank = '0;
  logic rd_en = 1'b0;
  logic [1:0] rd_bank = '0;
  logic [BankAddrW-1:0] rd_addr = '0;
  word_t rd_data;
  logic rd_uncorr;
  logic idle;
  hd_cb_fault_t fault;

  always #5 clk = !clk;

  hd_cb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .drain_i         (1'b0),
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
      .wuse_dec_i      (wuse_dec),
      .wuse_dec_bank_i (wuse_dec_bank),
      .rd_en_i         (rd_en),
      .rd_bank_i       (rd_bank),
      .rd_addr_i       (rd_addr),
      .rd_data_o       (rd_data),
      .rd_uncorr_o     (rd_uncorr),
      .idle_o          (idle),
      .fault_o         (fault)
  );

  // stand-alone encoder and decoder
  logic [LaneW-1:0] codec_data = '0;
  logic [LaneCheckW-1:0] codec_check;
  logic codec_valid = 1'b0;
  logic [CodeW-1:0] codec_code = '0;
  logic codec_out_valid;
  logic [LaneW-1:0] codec_out_data;
  logic codec_corr;
  logic codec_uncorr;

  hd_secded_enc u_codec_enc (
      .data_i (codec_data),
      .check_o(codec_check)
  );

  hd_secded_dec u_codec_dec (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (1'b0),
      .valid_i (codec_valid),
      .data_i  (codec_code[LaneW-1:0]),
      .check_i (codec_code[CodeW-1:LaneW]),
      .valid_o (codec_out_valid),
      .data_o  (codec_out_data),
      .corr_o  (codec_corr),
      .uncorr_o(codec_uncorr)
  );

  int errors = 0;
  int reads_checked = 0;
  int load_fails = 0;
  int corr_pulses = 0;
  int uncorr_pulses = 0;
  int taken_corr = 0;
  int taken_uncorr = 0;
  word_t model_mem[Cfg.NumBanks][BankWords];
  ram_word_t model_flips[Cfg.NumBanks][BankWords];

  // reference code: weight-three columns in lexicographic order without three of them
  function automatic logic [LaneCheckW-1:0] ref_column(int index);
    int n = 0;
    for (int a = 0; a < 7; a++) begin
      for (int b = a + 1; b < 7; b++) begin
        for (int c = b + 1; c < 7; c++) begin
          logic [LaneCheckW-1:0] column;
          column = (7'(1) << a) | (7'(1) << b) | (7'(1) << c);
          if ((column == 7'b0000111) || (column == 7'b0111000) || (column == 7'b1001001)) continue;
          if (n == index) return column;
          n++;
        end
      end
    end
    return '0;
  endfunction

  function automatic logic [LaneCheckW-1:0] ref_check(logic [LaneW-1:0] data);
    logic [LaneCheckW-1:0] check = '0;
    for (int j = 0; j < LaneW; j++) if (data[j]) check ^= ref_column(j);
    return check;
  endfunction

  // nearest code word by trying every single flip: 0 clean, 1 corrected, 2 uncorrectable
  function automatic int ref_decode(logic [CodeW-1:0] code, output logic [LaneW-1:0] data);
    data = code[LaneW-1:0];
    if (ref_check(code[LaneW-1:0]) == code[CodeW-1:LaneW]) return 0;
    for (int p = 0; p < CodeW; p++) begin
      logic [CodeW-1:0] trial;
      trial = code ^ (CodeW'(1) << p);
      if (ref_check(trial[LaneW-1:0]) == trial[CodeW-1:LaneW]) begin
        data = trial[LaneW-1:0];
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic int lane_of(int bit_index);
    if (bit_index < Cfg.AxiDataW) return bit_index / LaneW;
    return (bit_index - Cfg.AxiDataW) / LaneCheckW;
  endfunction

  function automatic int lane_bit(int lane, int code_bit);
    if (code_bit < LaneW) return lane * LaneW + code_bit;
    return Cfg.AxiDataW + lane * LaneCheckW + code_bit - LaneW;
  endfunction

  // backdoor, dispatched to the bank by a generate loop
  typedef struct {
    int addr;
    int bit_index;
  } flip_t;

  event  flip_event;
  flip_t flip_queue [Cfg.NumBanks][$];

  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_backdoor
    always @(flip_event) begin
      while (flip_queue[b].size() > 0) begin
        flip_t item;
        item = flip_queue[b].pop_front();
        dut.g_bank[b].u_ram.flip_bit(item.addr, item.bit_index);
      end
    end
  end

  // the RAM takes the flip in this time step, before the next clock edge
  task automatic flip(int bank, int addr, int bit_index);
    flip_queue[bank].push_back('{addr: addr, bit_index: bit_index});
    ->flip_event;
    model_flips[bank][addr][bit_index] = ~model_flips[bank][addr][bit_index];
  endtask

  // read checker
  typedef struct {
    bit valid;
    int bank;
    int addr;
    word_t data;
    bit [Lanes-1:0] lane_ok;
    bit corr;
    bit uncorr;
  } expect_t;

  expect_t pipe[Latency];
  expect_t last_read;

  function automatic expect_t expect_read(int bank, int addr);
    expect_t item;
    item.valid  = 1'b1;
    item.bank   = bank;
    item.addr   = addr;
    item.data   = model_mem[bank][addr];
    item.corr   = 1'b0;
    item.uncorr = 1'b0;
    for (int e = 0; e < Lanes; e++) begin
      int count = 0;
      for (int k = 0; k < CodeW; k++) count += int'(model_flips[bank][addr][lane_bit(e, k)]);
      item.lane_ok[e] = (count <= 1);
      if (count == 1) item.corr = 1'b1;
      if (count == 2) item.uncorr = 1'b1;
      if (count > 2) begin
        $error("test flipped %0d bits of one code word", count);
        errors++;
      end
    end
    if (item.uncorr) item.corr = 1'b0;
    return item;
  endfunction

  always @(negedge clk) begin
    #2;
    // fault pulse one cycle after the data
    if (rst_n && !clear) begin
      if (fault.ecc_corr !== (last_read.valid && last_read.corr) ||
          fault.ecc_uncorr !== (last_read.valid && last_read.uncorr)) begin
        $error("ecc pulses corr %b uncorr %b, expected %b %b", fault.ecc_corr, fault.ecc_uncorr,
               last_read.valid && last_read.corr, last_read.valid && last_read.uncorr);
        errors++;
      end else if ((fault.ecc_corr || fault.ecc_uncorr) &&
                   (int'(fault.ecc_bank) != last_read.bank || int'(fault.ecc_addr) != last_read.addr)) begin
        $error("ecc location %0d/%0d, expected %0d/%0d", fault.ecc_bank, fault.ecc_addr,
               last_read.bank, last_read.addr);
        errors++;
      end
    end
    corr_pulses += int'(fault.ecc_corr);
    uncorr_pulses += int'(fault.ecc_uncorr);

    // idle while no read is requested, decoded or waiting for its pulse
    if (rst_n) begin
      logic idle_expected;
      idle_expected = !rd_en && !fault.ecc_corr && !fault.ecc_uncorr;
      for (int s = 0; s < Latency; s++) if (pipe[s].valid) idle_expected = 1'b0;
      if (idle !== idle_expected) begin
        $error("idle %b, expected %b", idle, idle_expected);
        errors++;
      end
    end

    last_read = pipe[Latency-1];
    if (pipe[Latency-1].valid) begin
      for (int e = 0; e < Lanes; e++) begin
        if (pipe[Latency-1].lane_ok[e] &&
            rd_data[e*LaneW+:LaneW] !== pipe[Latency-1].data[e*LaneW+:LaneW]) begin
          $error("bank %0d word %0d lane %0d read %h, expected %h", pipe[Latency-1].bank,
                 pipe[Latency-1].addr, e, rd_data[e*LaneW+:LaneW],
                 pipe[Latency-1].data[e*LaneW+:LaneW]);
          errors++;
        end
      end
      if (rd_uncorr !== pipe[Latency-1].uncorr) begin
        $error("bank %0d word %0d uncorr %b, expected %b", pipe[Latency-1].bank,
               pipe[Latency-1].addr, rd_uncorr, pipe[Latency-1].uncorr);
        errors++;
      end
      reads_checked++;
    end else if (rst_n && rd_uncorr !== 1'b0) begin
      $error("uncorr without a read");
      errors++;
    end
    for (int s = Latency - 1; s > 0; s--) pipe[s] = pipe[s-1];
    pipe[0].valid = 1'b0;
    if (rd_en && !clear) begin
      pipe[0] = expect_read(int'(rd_bank), int'(rd_addr));
      taken_corr += int'(pipe[0].corr);
      taken_uncorr += int'(pipe[0].uncorr);
    end
    if (clear) begin
      for (int s = 0; s < Latency; s++) pipe[s].valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fault.load_fail) load_fails++;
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

  // in-use counts of the model, updated by every pulse of the tasks below
  int use_model[Cfg.NumBanks];

  task automatic count_pulse(bit inc, int inc_bank, bit dec, int dec_bank, bit wdec,
                             int wdec_bank);
    use_inc = inc;
    use_inc_bank = 2'(inc_bank);
    use_dec = dec;
    use_dec_bank = 2'(dec_bank);
    wuse_dec = wdec;
    wuse_dec_bank = 2'(wdec_bank);
    if (inc) use_model[inc_bank]++;
    if (dec) use_model[dec_bank]--;
    if (wdec) use_model[wdec_bank]--;
    @(negedge clk);
    use_inc  = 1'b0;
    use_dec  = 1'b0;
    wuse_dec = 1'b0;
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      if (int'(dut.use_q[b]) != use_model[b]) begin
        $error("bank %0d in use %0d times, expected %0d", b, dut.use_q[b], use_model[b]);
        errors++;
      end
    end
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
      model_flips[bank][w] = '0;
    end
  endtask

  task automatic send_verdict(int stream, int bank, hd_e2e_kind_e kind);
    verdict_valid = 1'b1;
    verdict = '{stream: 4'(stream), land: 2'(bank), kind: kind};
    @(negedge clk);
    verdict_valid = 1'b0;
  endtask

  task automatic read_word(int bank, int addr);
    rd_en   = 1'b1;
    rd_bank = 2'(bank);
    rd_addr = BankAddrW'(addr);
    @(negedge clk);
    rd_en = 1'b0;
  endtask

  task automatic drain();
    repeat (Latency + 2) @(negedge clk);
  endtask

  task automatic read_bank(int bank);
    for (int w = 0; w < BankWords; w++) begin
      rd_en   = 1'b1;
      rd_bank = 2'(bank);
      rd_addr = BankAddrW'(w);
      @(negedge clk);
    end
    rd_en = 1'b0;
    drain();
  endtask

  // Reads the whole bank while single bits flip in words ahead of the read, up to
  // one per code word, and returns the number of words that carry a flip.
  task automatic read_bank_flipping(int bank, int percent, output int flipped_words);
    flipped_words = 0;
    for (int w = 0; w < BankWords; w++) begin
      if ($urandom_range(99) < percent) begin
        int addr;
        int lane;
        addr = $urandom_range(BankWords - 1);
        lane = $urandom_range(Lanes - 1);
        if (!(|(model_flips[bank][addr] & lane_mask(lane)))) begin
          if (model_flips[bank][addr] == '0) flipped_words++;
          flip(bank, addr, lane_bit(lane, $urandom_range(CodeW - 1)));
        end
      end
      rd_en   = 1'b1;
      rd_bank = 2'(bank);
      rd_addr = BankAddrW'(w);
      @(negedge clk);
    end
    rd_en = 1'b0;
    drain();
  endtask

  // engine clear as hd_jobs raises it, in the cycle after the first idle one
  task automatic engine_clear(int bank_killed);
    do begin
      @(negedge clk);
      #1;
    end while (!idle);
    @(negedge clk);
    clear = 1'b1;
    #1;
    if (bank_killed >= 0) expect_state(bank_killed, BankInvalid, "uncorrectable read before the clear");
    @(negedge clk);
    clear = 1'b0;
  endtask

  // reads of the listed words with gaps of up to max_gap cycles
  task automatic read_list(int bank, int addrs[$], int max_gap);
    foreach (addrs[n]) begin
      rd_en   = 1'b1;
      rd_bank = 2'(bank);
      rd_addr = BankAddrW'(addrs[n]);
      @(negedge clk);
      rd_en = 1'b0;
      if (max_gap > 0) repeat ($urandom_range(max_gap)) @(negedge clk);
    end
  endtask

  function automatic ram_word_t lane_mask(int lane);
    ram_word_t mask = '0;
    for (int k = 0; k < CodeW; k++) mask[lane_bit(lane, k)] = 1'b1;
    return mask;
  endfunction

  task automatic unflip_bank(int bank);
    for (int w = 0; w < BankWords; w++) begin
      for (int k = 0; k < RamW; k++) if (model_flips[bank][w][k]) flip(bank, w, k);
    end
  endtask

  // codec checker against the reference decoder, two cycles after the input
  typedef struct {
    bit valid;
    logic [LaneW-1:0] data;
    int kind;
  } codec_expect_t;

  codec_expect_t codec_pipe[2];
  int codec_words = 0;
  int codec_kinds[3] = '{0, 0, 0};

  always @(negedge clk) begin
    #2;
    if (codec_pipe[1].valid) begin
      if (!codec_out_valid || codec_corr !== (codec_pipe[1].kind == 1) ||
          codec_uncorr !== (codec_pipe[1].kind == 2) ||
          (codec_pipe[1].kind < 2 && codec_out_data !== codec_pipe[1].data)) begin
        $error("decoder gave %h corr %b uncorr %b, reference %h kind %0d", codec_out_data,
               codec_corr, codec_uncorr, codec_pipe[1].data, codec_pipe[1].kind);
        errors++;
      end
      codec_words++;
      codec_kinds[codec_pipe[1].kind]++;
    end
    codec_pipe[1] = codec_pipe[0];
    codec_pipe[0].valid = codec_valid;
    if (codec_valid) codec_pipe[0].kind = ref_decode(codec_code, codec_pipe[0].data);
  end

  // encodes data with the design encoder, checks it against the reference and
  // sends it with the given flips to the decoder
  task automatic codec_send(logic [LaneW-1:0] data, logic [CodeW-1:0] flips);
    codec_data = data;
    #1;
    if (codec_check !== ref_check(data)) begin
      $error("encoder gave %h for %h, reference %h", codec_check, data, ref_check(data));
      errors++;
    end
    codec_code  = {codec_check, data} ^ flips;
    codec_valid = 1'b1;
    @(negedge clk);
    codec_valid = 1'b0;
  endtask

  task automatic codec_test();
    logic [LaneW-1:0] data;

    // random words, clean, with one flip and with two
    for (int n = 0; n < 2000; n++) begin
      int p;
      int q;
      data = $urandom();
      p = $urandom_range(CodeW - 1);
      q = (p + 1 + $urandom_range(CodeW - 2)) % CodeW;
      codec_send(data, '0);
      codec_send(data, CodeW'(1) << p);
      codec_send(data, (CodeW'(1) << p) | (CodeW'(1) << q));
    end

    // every position and every pair for a few words
    for (int n = 0; n < 4; n++) begin
      case (n)
        0: data = '0;
        1: data = '1;
        default: data = $urandom();
      endcase
      for (int p = 0; p < CodeW; p++) begin
        codec_send(data, CodeW'(1) << p);
        for (int q = p + 1; q < CodeW; q++) codec_send(data, (CodeW'(1) << p) | (CodeW'(1) << q));
      end
    end

    // arbitrary received words, which include three or more flips
    for (int n = 0; n < 2000; n++) begin
      data = $urandom();
      codec_send(data, {7'($urandom()), 32'($urandom())});
    end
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

    // both decrement ports, in one cycle for one bank and for two, beside an increment
    foreach (use_model[b]) use_model[b] = 0;
    count_pulse(1, 0, 0, 0, 0, 0);
    count_pulse(1, 0, 0, 0, 0, 0);
    count_pulse(1, 0, 0, 0, 0, 0);
    count_pulse(1, 1, 0, 0, 0, 0);
    count_pulse(1, 1, 0, 0, 0, 0);
    count_pulse(0, 0, 1, 0, 1, 0);
    count_pulse(1, 0, 1, 0, 1, 1);
    count_pulse(0, 0, 1, 1, 1, 0);
    count_pulse(1, 1, 0, 0, 1, 1);
    request_load(0, 0);
    land_bank(0, 1);
    send_verdict(StreamCodebook, 0, E2eOk);
    request_load(1, 0);
    land_bank(1, 1);
    send_verdict(StreamCodebook, 1, E2eOk);

    // a load waits for a count that only the second port drops
    count_pulse(1, 1, 0, 0, 0, 0);
    fork
      request_load(1, 20);
      begin
        repeat (20) @(negedge clk);
        count_pulse(0, 0, 0, 0, 1, 1);
      end
    join
    land_bank(1, 1);
    send_verdict(StreamCodebook, 1, E2eOk);

    // the engine clear drops every count
    count_pulse(1, 0, 0, 0, 0, 0);
    count_pulse(1, 1, 0, 0, 0, 0);
    count_pulse(1, 1, 0, 0, 0, 0);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    foreach (use_model[b]) use_model[b] = 0;
    count_pulse(0, 0, 0, 0, 0, 0);
    request_load(0, 0);
    land_bank(0, 1);
    send_verdict(StreamCodebook, 0, E2eOk);
    expect_state(0, BankValid, "reload after a clear with counts held");
    read_bank(0);
    read_bank(1);
    repeat (5) @(negedge clk);

    // encoder and decoder against the reference code
    codec_test();

    // every bit of one stored word corrected in turn
    begin
      int addr;
      int start_count;
      addr = $urandom_range(BankWords - 1);
      start_count = corr_pulses;
      for (int k = 0; k < RamW; k++) begin
        flip(0, addr, k);
        read_word(0, addr);
        flip(0, addr, k);
        @(negedge clk);
      end
      drain();
      if (corr_pulses - start_count != RamW) begin
        $error("%0d corrected pulses for %0d single flips", corr_pulses - start_count, RamW);
        errors++;
      end
      expect_state(0, BankValid, "single flips");
    end

    // single flips while the bank is read, then one pulse per flipped word
    begin
      int flipped;
      int start_count;
      read_bank_flipping(1, 20, flipped);
      start_count = corr_pulses;
      read_bank(1);
      if (corr_pulses - start_count != flipped) begin
        $error("%0d corrected pulses for %0d flipped words", corr_pulses - start_count, flipped);
        errors++;
      end
      unflip_bank(1);
      start_count = corr_pulses;
      read_bank(1);
      if (corr_pulses != start_count || uncorr_pulses != 0) begin
        $error("ecc pulses after the flips were undone");
        errors++;
      end
      expect_state(1, BankValid, "single flips while reading");
    end

    // A double flip poisons the read and takes the bank out of selection while
    // two jobs still hold it. They keep reading, and the reload waits for them.
    begin
      int addr;
      int lane;
      int first;
      int second;
      int start_count;
      use_pulse(1, 1, 0, 0);
      use_pulse(1, 1, 0, 0);
      addr   = $urandom_range(BankWords - 1);
      lane   = $urandom_range(Lanes - 1);
      first  = $urandom_range(CodeW - 1);
      second = (first + 1 + $urandom_range(CodeW - 2)) % CodeW;
      flip(1, addr, lane_bit(lane, first));
      flip(1, addr, lane_bit(lane, second));
      start_count = uncorr_pulses;
      read_word(1, addr);
      drain();
      expect_state(1, BankInvalid, "double flip");
      if (uncorr_pulses != start_count + 1) begin
        $error("%0d uncorrectable pulses for one double flip", uncorr_pulses - start_count);
        errors++;
      end
      read_bank(1);
      expect_state(1, BankInvalid, "reads after a double flip");
      fork
        request_load(1, 20);
        begin
          repeat (10) @(negedge clk);
          use_pulse(0, 0, 1, 1);
          repeat (10) @(negedge clk);
          use_pulse(0, 0, 1, 1);
        end
      join
      land_bank(1, 1);
      send_verdict(StreamCodebook, 1, E2eOk);
      expect_state(1, BankValid, "reload after a double flip");
      read_bank(1);
    end

    // a double flip in a bank that already has a load queued leaves the load queued
    begin
      int addr;
      int lane;
      addr = $urandom_range(BankWords - 1);
      lane = $urandom_range(Lanes - 1);
      use_pulse(1, 0, 0, 0);
      flip(0, addr, lane_bit(lane, LaneW));
      flip(0, addr, lane_bit(lane, 0));
      fork
        request_load(0, 12);
        begin
          repeat (3) @(negedge clk);
          read_word(0, addr);
          drain();
          expect_state(0, BankInvalid, "double flip with a load queued");
          repeat (5) @(negedge clk);
          use_pulse(0, 0, 1, 0);
        end
      join
      land_bank(0, 1);
      send_verdict(StreamCodebook, 0, E2eOk);
      expect_state(0, BankValid, "queued load after a double flip");
      read_bank(0);
    end
    repeat (5) @(negedge clk);

    // An engine clear requested while words with flips are read waits for them,
    // so every taken read is counted and the double flip kills its bank first.
    begin
      int addrs[$];
      int corr_before;
      int uncorr_before;
      int taken_corr_before;
      int taken_uncorr_before;
      int single_a;
      int single_b;
      int double_addr;
      corr_before = corr_pulses;
      uncorr_before = uncorr_pulses;
      taken_corr_before = taken_corr;
      taken_uncorr_before = taken_uncorr;
      single_a = 5;
      double_addr = 6;
      single_b = 7;
      flip(1, single_a, lane_bit(0, $urandom_range(CodeW - 1)));
      flip(1, double_addr, lane_bit(Lanes - 1, 0));
      flip(1, double_addr, lane_bit(Lanes - 1, LaneW));
      flip(1, single_b, lane_bit(Lanes / 2, $urandom_range(CodeW - 1)));
      for (int w = 0; w < 24; w++) addrs.push_back(8 + w);
      addrs.push_back(single_a);
      addrs.push_back(double_addr);
      addrs.push_back(single_b);
      expect_state(1, BankValid, "before the drain");
      fork
        read_list(1, addrs, 0);
        begin
          repeat (4) @(negedge clk);
          engine_clear(1);
        end
      join
      drain();
      if (taken_corr - taken_corr_before != 2 || taken_uncorr - taken_uncorr_before != 1) begin
        $error("drain reads: %0d corrected and %0d uncorrectable taken, expected 2 and 1",
               taken_corr - taken_corr_before, taken_uncorr - taken_uncorr_before);
        errors++;
      end
      if (corr_pulses - corr_before != 2 || uncorr_pulses - uncorr_before != 1) begin
        $error("drain reads: %0d corrected and %0d uncorrectable pulses, expected 2 and 1",
               corr_pulses - corr_before, uncorr_pulses - uncorr_before);
        errors++;
      end
      expect_state(1, BankInvalid, "double flip read in the drain");

      // clears among reads with random gaps, some in the clear cycle itself
      addrs.delete();
      for (int w = 0; w < BankWords; w += 5) flip(0, w, lane_bit($urandom_range(Lanes - 1),
                                                                $urandom_range(CodeW - 1)));
      for (int n = 0; n < 200; n++) addrs.push_back($urandom_range(BankWords - 1));
      corr_before = corr_pulses;
      taken_corr_before = taken_corr;
      fork
        read_list(0, addrs, 6);
        for (int n = 0; n < 4; n++) begin
          repeat ($urandom_range(100, 20)) @(negedge clk);
          engine_clear(-1);
        end
      join
      drain();
      if (corr_pulses - corr_before != taken_corr - taken_corr_before) begin
        $error("clears among reads: %0d corrected pulses for %0d corrected reads taken",
               corr_pulses - corr_before, taken_corr - taken_corr_before);
        errors++;
      end
      expect_state(0, BankValid, "single flips across clears");
      unflip_bank(0);
      request_load(1, 0);
      land_bank(1, 1);
      send_verdict(StreamCodebook, 1, E2eOk);
      expect_state(1, BankValid, "reload after the drain");
      read_bank(1);
    end
    repeat (5) @(negedge clk);

    if (errors == 0 && reads_checked > 0 && codec_words > 0) begin
      $display("PASS tb_cb: %0d reads, %0d load failures, %0d corrected, %0d uncorrectable",
               reads_checked, load_fails, corr_pulses, uncorr_pulses);
      $display("PASS tb_cb codec: %0d words, %0d clean, %0d corrected, %0d uncorrectable",
               codec_words, codec_kinds[0], codec_kinds[1], codec_kinds[2]);
    end else begin
      $error("FAIL tb_cb: %0d errors, %0d reads", errors, reads_checked);
    end
    $finish;
  end

endmodule
