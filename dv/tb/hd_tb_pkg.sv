// record fields are bytes and ints by design, and several model fields serve only some tests
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
package hd_tb_pkg;

  import hd_pkg::*;

  typedef byte unsigned bytes_t[$];

  int unsigned error_count = 0;

  // 0.05 grid step in units of 2^-15 step
  localparam int OffsetTolerance = 1638;

  typedef enum int {
    CorruptNone,
    CorruptCrc,
    CorruptReplay,
    CorruptId,
    CorruptLength,
    CorruptReadError
  } corrupt_e;

  // a transfer that the memory model holds for a set number of cycles
  typedef enum int {
    TimedNone,
    TimedAr,
    TimedR,
    TimedAw,
    TimedW,
    TimedB
  } timed_hold_e;

  // a job for the host to place in its ring
  class hd_submit_request;
    int ring;
    hd_desc_t desc;
    logic [7:0] expect_fault;
    corrupt_e desc_corrupt;
    corrupt_e snap_corrupt;
    int desc_counter_set;
    int snap_counter_set;
    bit publish;
    int snap_misalign;
  endclass

  function automatic void fail(string message);
    error_count++;
    $display("ERROR @%0t: %s", $time, message);
  endfunction

  // crc-32 of ieee 802.3, reflected, as zlib computes it
  function automatic logic [31:0] crc32(const ref bytes_t data);
    /* verilator no_inline_task */
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic void put_le(ref bytes_t data, input int offset, input logic [31:0] value,
                                 input int size);
    /* verilator no_inline_task */
    for (int i = 0; i < size; i++) data[offset+i] = value[8*i+:8];
  endfunction

  function automatic logic [31:0] get_le(const ref bytes_t data, input int offset, input int size);
    /* verilator no_inline_task */
    logic [31:0] value = '0;
    for (int i = 0; i < size; i++) value[8*i+:8] = data[offset+i];
    return value;
  endfunction

  // header and crc in front of a payload
  function automatic bytes_t make_object(logic [31:0] data_id, logic [15:0] counter,
                                         logic [15:0] length, const ref bytes_t payload);
    /* verilator no_inline_task */
    bytes_t object;
    for (int i = 0; i < 16; i++) object.push_back(8'h00);
    put_le(object, 0, data_id, 4);
    put_le(object, 4, 32'(counter), 2);
    put_le(object, 6, 32'(length), 2);
    foreach (payload[i]) object.push_back(payload[i]);
    put_le(object, 12, crc32(object), 4);
    return object;
  endfunction

  function automatic bytes_t words_to_bytes(const ref logic [31:0] words[$]);
    /* verilator no_inline_task */
    bytes_t data;
    foreach (words[i]) for (int b = 0; b < 4; b++) data.push_back(words[i][8*b+:8]);
    return data;
  endfunction

  // period of the testbench clock in ns
  localparam longint ClockPeriod = 10;

  // host side of apb
  class hd_apb_host;
    virtual hd_tb_apb_if bus;
    semaphore lock;

    function new(virtual hd_tb_apb_if bus);
      this.bus = bus;
      lock = new(1);
    endfunction

    // rising edges of the testbench clock from time zero, the first half a period in
    function automatic longint unsigned edge_now();
      return longint'($time) / ClockPeriod;
    endfunction

    // the first rising edge after the present time step
    function automatic longint unsigned next_edge();
      return (longint'($time) + ClockPeriod / 2) / ClockPeriod;
    endfunction

    // setup and access phases, with the lock held by the caller
    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error,
                            output longint unsigned setup_edge, output longint unsigned ready_edge);
      hd_apb_req_t req = '0;
      int waited = 0;
      @(posedge bus.clk_i);
      setup_edge = edge_now();
      req.psel   = 1'b1;
      req.pwrite = write;
      req.paddr  = addr;
      req.pwdata = wdata;
      req.pstrb  = write ? 4'hF : 4'h0;
      bus.req <= req;
      @(posedge bus.clk_i);
      req.penable = 1'b1;
      bus.req <= req;
      forever begin
        @(posedge bus.clk_i);
        if (bus.rsp.pready) break;
        waited++;
        if (waited > 20000) begin
          fail($sformatf("apb access to %03x never completed", addr));
          $display("TEST FAILED");
          $fatal(1, "apb hang");
        end
      end
      if (waited == 0 && bus.reset_age > 8)
        fail($sformatf("apb access to %03x had no wait state", addr));
      ready_edge = edge_now();
      rdata = bus.rsp.prdata;
      error = bus.rsp.pslverr;
      bus.req <= '0;
    endtask

    task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit error);
      longint unsigned setup_edge, ready_edge;
      lock.get(1);
      transfer(write, addr, wdata, rdata, error, setup_edge, ready_edge);
      lock.put(1);
    endtask

    // An access placed on a clock edge must begin its setup phase on that edge. One that finds
    // the bus held by another access, or is asked for an edge already past, fails the test
    // instead of moving a sweep unnoticed.
    task automatic access_at(input longint unsigned start_edge, input bit write,
                             input logic [11:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output bit error,
                             output longint unsigned ready_edge);
      longint unsigned setup_edge;
      bit held;
      while (next_edge() < start_edge) @(posedge bus.clk_i);
      held = lock.try_get(1) == 0;
      if (held) lock.get(1);
      transfer(write, addr, wdata, rdata, error, setup_edge, ready_edge);
      lock.put(1);
      if (setup_edge != start_edge) begin
        fail($sformatf(
             "access to %03x placed on edge %0d began on edge %0d%s",
             addr,
             start_edge,
             setup_edge,
             held ? ", after another access held the bus" : ""
             ));
      end
    endtask

    // Reads poll_addr in back-to-back transfers with no idle cycle between them, then makes the
    // given access in the cycle after the read that saw the value, so it meets the first cycle.
    task automatic poll_then_access(logic [11:0] poll_addr, logic [31:0] mask, logic [31:0] value,
                                    int unsigned limit, input bit write, input logic [11:0] addr,
                                    input logic [31:0] wdata, output logic [31:0] rdata,
                                    output bit error, output int unsigned polls);
      hd_apb_req_t req = '0;
      int unsigned cycles = 0;
      bit found = 0;
      polls = 0;
      lock.get(1);
      @(posedge bus.clk_i);
      req.psel  = 1'b1;
      req.paddr = poll_addr;
      bus.req <= req;
      forever begin
        @(posedge bus.clk_i);
        req.penable = 1'b1;
        bus.req <= req;
        do begin
          @(posedge bus.clk_i);
          cycles++;
          if (cycles > limit) begin
            fail($sformatf("%03x: no response or no match after %0d cycles", poll_addr, limit));
            bus.req <= '0;
            lock.put(1);
            return;
          end
        end while (!bus.rsp.pready);
        rdata = bus.rsp.prdata;
        error = bus.rsp.pslverr;
        if (found) break;
        polls++;
        found = !error && (rdata & mask) == value;
        req = '0;
        req.psel = 1'b1;
        if (found) begin
          req.pwrite = write;
          req.paddr  = addr;
          req.pwdata = wdata;
          req.pstrb  = write ? 4'hF : 4'h0;
        end else begin
          req.paddr = poll_addr;
        end
        bus.req <= req;
      end
      bus.req <= '0;
      lock.put(1);
    endtask

    task automatic write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0);
      logic [31:0] rdata;
      bit error;
      access (1'b1, addr, data, rdata, error);
      if (error != expect_error) begin
        fail($sformatf(
             "write %08x to %03x: pslverr %0d, expected %0d", data, addr, error, expect_error));
      end
    endtask

    task automatic read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
      bit error;
      access (1'b0, addr, 32'h0, data, error);
      if (error != expect_error) begin
        fail($sformatf("read of %03x: pslverr %0d, expected %0d", addr, error, expect_error));
      end
    endtask

    task automatic check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask, string name);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        fail($sformatf(
             "%s at %03x reads %08x, expected %08x (mask %08x)", name, addr, data, expected, mask));
      end
    endtask

    task automatic poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value,
                        int unsigned limit, string what);
      logic [31:0] data;
      int unsigned waited = 0;
      forever begin
        read(addr, data);
        if ((data & mask) == value) break;
        if (waited > limit) begin
          fail($sformatf("%s: %03x reads %08x after %0d cycles", what, addr, data, limit));
          break;
        end
        repeat (20) @(posedge bus.clk_i);
        waited += 24;
      end
    endtask
  endclass

  // one scene of the case file
  class hd_scene;
    int id;
    int num_ch, num_basis, num_angles, num_sub, num_snap, num_virt, fb_en, cw_count, bank;
    logic [15:0] thr_frac;
    logic [31:0] samples[$];
    int exponent, rank, rank_clear, peak_count, qualifies;
    int peak_index[4], peak_offset[4], peak_edge[4];
  endclass

  class hd_case_file;
    int cb_codewords, cb_nmax;
    logic [31:0] codebook[$];
    hd_scene scenes[$];

    function automatic void check_crc(const ref logic [31:0] words[$], input int counter,
                                      input logic [31:0] expected, input string what);
      bytes_t payload = words_to_bytes(words);
      bytes_t object = make_object(32'h0, 16'(counter), 16'(payload.size()), payload);
      logic [31:0] crc = get_le(object, 12, 4);
      if (crc !== expected) fail($sformatf("%s crc %08x, zlib gives %08x", what, crc, expected));
    endfunction

    function automatic void read_words(int fd, int count, ref logic [31:0] words[$]);
      logic [31:0] word;
      for (int i = 0; i < count; i++) begin
        void'($fscanf(fd, "%h", word));
        words.push_back(word);
      end
    endfunction

    function automatic int load(string path);
      int fd = $fopen(path, "r");
      string keyword;
      logic [31:0] crc;
      if (fd == 0) begin
        fail($sformatf("cannot open case file %s", path));
        return 0;
      end
      while ($fscanf(
          fd, "%s", keyword
      ) == 1) begin
        if (keyword == "build") begin
          void'($fscanf(fd, "%s", keyword));
        end else if (keyword == "codebook") begin
          void'($fscanf(fd, "%d %d %h", cb_codewords, cb_nmax, crc));
          read_words(fd, cb_codewords * cb_nmax, codebook);
          check_crc(codebook, 0, crc, "codebook");
        end else if (keyword == "scene") begin
          hd_scene scene = new();
          int thr;
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %h",
              scene.id,
              scene.num_ch,
              scene.num_basis,
              scene.num_angles,
              scene.num_sub,
              scene.num_snap,
              scene.num_virt,
              scene.fb_en,
              scene.cw_count,
              thr,
              scene.bank,
              crc
          ));
          scene.thr_frac = 16'(thr);
          read_words(fd, scene.num_virt * scene.num_snap, scene.samples);
          check_crc(scene.samples, scene.id, crc, $sformatf("scene %0d", scene.id));
          void'($fscanf(fd, "%s", keyword));
          void'($fscanf(
              fd,
              "%d %d %d %d %d",
              scene.exponent,
              scene.rank,
              scene.rank_clear,
              scene.peak_count,
              scene.qualifies
          ));
          for (int p = 0; p < 4; p++) begin
            void'($fscanf(fd, "%d %d %d", scene.peak_index[p], scene.peak_offset[p],
                          scene.peak_edge[p]));
          end
          scenes.push_back(scene);
        end else begin
          fail($sformatf("case file %s: unexpected word %s", path, keyword));
          break;
        end
      end
      $fclose(fd);
      return scenes.size();
    endfunction
  endclass

  // expected result of one weights job, from the emulation
  class hd_weights_entry;
    string source;
    int scene, num_ch, num_basis, num_sub, fb_en;
    int load_frac;
    int status, rank, peak_count;
    int peak_index[4], peak_offset[4], peak_edge[4];
    // record bytes from 64 on, Kmax blocks of one exponent word and Nmax weights
    logic [31:0] words[$];
    // the float model's weights of the reported angles, angle-major
    real float_re[$];
    real float_im[$];
  endclass

  class hd_weights_file;
    int max_angles, max_ch;
    hd_weights_entry entries[string];
    hd_weights_entry by_scene[string][$];

    function automatic string key(string source, int scene, int num_ch, int num_basis, int num_sub,
                                  int fb_en, int load_frac);
      return $sformatf("%s/%0d/%0d/%0d/%0d/%0d/%0d", source, scene, num_ch, num_basis, num_sub,
                       fb_en, load_frac);
    endfunction

    function automatic int load(string path);
      int fd = $fopen(path, "r");
      string keyword;
      if (fd == 0) begin
        fail($sformatf("cannot open weights file %s", path));
        return 0;
      end
      while ($fscanf(
          fd, "%s", keyword
      ) == 1) begin
        if (keyword == "wbuild") begin
          void'($fscanf(fd, "%s %d %d", keyword, max_angles, max_ch));
        end else if (keyword == "weights") begin
          hd_weights_entry entry = new();
          logic [31:0] word;
          real value;
          void'($fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d %d",
              entry.source,
              entry.scene,
              entry.num_ch,
              entry.num_basis,
              entry.num_sub,
              entry.fb_en,
              entry.load_frac,
              entry.status,
              entry.rank,
              entry.peak_count
          ));
          for (int p = 0; p < 4; p++) begin
            void'($fscanf(fd, "%d %d %d", entry.peak_index[p], entry.peak_offset[p],
                          entry.peak_edge[p]));
          end
          for (int i = 0; i < max_angles * (max_ch + 1); i++) begin
            void'($fscanf(fd, "%h", word));
            entry.words.push_back(word);
          end
          void'($fscanf(fd, "%s", keyword));
          if (keyword != "float") begin
            fail($sformatf("weights file %s: %s where float was expected", path, keyword));
            break;
          end
          for (int i = 0; i < entry.peak_count * entry.num_ch; i++) begin
            void'($fscanf(fd, "%f", value));
            entry.float_re.push_back(value);
            void'($fscanf(fd, "%f", value));
            entry.float_im.push_back(value);
          end
          entries[key(entry.source, entry.scene, entry.num_ch, entry.num_basis, entry.num_sub,
                      entry.fb_en, entry.load_frac)] = entry;
          by_scene[$sformatf("%s/%0d", entry.source, entry.scene)].push_back(entry);
        end else begin
          fail($sformatf("weights file %s: unexpected word %s", path, keyword));
          break;
        end
      end
      $fclose(fd);
      return entries.size();
    endfunction

    // a job whose expectation is missing cannot be checked, so the lookup fails the test
    function automatic hd_weights_entry find(string source, int scene, int num_ch, int num_basis,
                                             int num_sub, int fb_en, int load_frac);
      string name = key(source, scene, num_ch, num_basis, num_sub, fb_en, load_frac);
      if (!entries.exists(name)) begin
        fail($sformatf("no expected weights for job %s", name));
        return null;
      end
      return entries[name];
    endfunction
  endclass

  // what one job must produce
  class hd_expect;
    int ring;
    logic [15:0] index;
    logic [31:0] tag;
    logic [7:0] fault;
    hd_scene scene;
    longint unsigned snap_last_beat;
    // shape of a job without a scene
    int num_basis = 0;
    int num_angles = 0;
    int cw_count = 0;
    // weights of a job of a weights ring, null where only the record's structure is checked
    hd_weights_entry wexp;
  endclass

  class hd_ring_model;
    int ring;
    int size_log2 = 4;
    longint unsigned cpl_base;
    logic [31:0] rec_data_id;
    logic [15:0] first_index;
    logic [15:0] first_counter;
    hd_expect expected[int];
    bytes_t accepted[int];
    int rewrites_allowed = 0;
    // indices that run again after a recovery and may rewrite their record once
    bit redo[int];
    // long records in slots of slot_bytes, whose base ignores CPL_BASE bits below the slot
    bit weights = 0;
    int slot_bytes = 64;

    function new(int ring);
      this.ring = ring;
    endfunction

    function automatic longint unsigned slot_base();
      return cpl_base & ~(longint'(slot_bytes) - 1);
    endfunction

    function automatic bit owns(longint unsigned addr);
      return addr >= slot_base() && addr < slot_base() + slot_bytes * (longint'(1) << size_log2);
    endfunction
  endclass

  // transaction-level model of rings and records, with the scoreboard
  class hd_ref_model;
    hd_ring_model rings[4];
    int records_checked = 0;
    int qualifying_scenes = 0;
    int matched_scenes = 0;
    int matched_peaks = 0;
    int offsets_within = 0;

    // build limits of the weights record, and the stored codewords that steer each weight vector
    int max_angles = 0;
    int max_ch = 0;
    logic [31:0] codebook[$];
    int cb_nmax = 0;
    int weight_records = 0;
    int weight_vectors = 0;
    int weights_within = 0;
    real worst_relative = 0.0;
    real worst_distortion = 0.0;
    real sum_relative = 0.0;

    function new();
      for (int r = 0; r < 4; r++) rings[r] = new(r);
    endfunction

    function automatic int record_bytes(int ring_number);
      return rings[ring_number].weights ? 64 + 4 * max_angles * (max_ch + 1) : 64;
    endfunction

    function automatic void expect_job(hd_expect job);
      hd_ring_model ring = rings[job.ring];
      if (ring.expected.exists(int'(job.index))) begin
        fail($sformatf("ring %0d index %0d expected twice", job.ring, job.index));
      end
      ring.expected[int'(job.index)] = job;
    endfunction

    function automatic void check_record(longint unsigned addr, const ref bytes_t data);
      int ring_number = -1;
      hd_ring_model ring;
      hd_expect job;
      logic [31:0] crc_seen;
      bytes_t zeroed = data;
      logic [15:0] index, counter;
      logic [7:0] fault, status, rank, count, exponent, edge_mask;
      string where;

      for (int r = 0; r < 4; r++) if (rings[r].owns(addr)) ring_number = r;
      if (ring_number < 0) begin
        fail($sformatf("record write to %010x outside every completion ring", addr));
        return;
      end
      ring = rings[ring_number];
      records_checked++;

      // header
      crc_seen = get_le(data, 12, 4);
      put_le(zeroed, 12, 32'h0, 4);
      if (crc32(zeroed) !== crc_seen) fail($sformatf("record at %010x: bad crc", addr));
      if (get_le(data, 0, 4) !== ring.rec_data_id) begin
        fail($sformatf("record at %010x: data id %08x", addr, get_le(data, 0, 4)));
      end
      if (data.size() != record_bytes(ring_number)) begin
        fail($sformatf("record at %010x: %0d bytes", addr, data.size()));
        return;
      end
      if (get_le(data, 6, 2) !== 32'(record_bytes(ring_number) - 16))
        fail($sformatf("record at %010x: length %0d", addr, get_le(data, 6, 2)));
      if (get_le(data, 8, 4) !== 32'(ring_number)) fail($sformatf("record at %010x: flags", addr));

      index   = 16'(get_le(data, 20, 2));
      counter = 16'(get_le(data, 4, 2));
      where   = $sformatf("ring %0d index %0d", ring_number, index);
      if (64'(index & 16'((1 << ring.size_log2) - 1)) * ring.slot_bytes + ring.slot_base() != addr) begin
        fail($sformatf("%s: written to slot address %010x", where, addr));
      end
      if (!ring.expected.exists(int'(index))) begin
        fail($sformatf("%s: record of no submitted job", where));
        return;
      end
      job = ring.expected[int'(index)];
      if (counter !== 16'(ring.first_counter + (index - ring.first_index))) begin
        fail($sformatf(
             "%s: counter %0d, expected %0d",
             where,
             counter,
             16'(ring.first_counter + (index - ring.first_index))
             ));
      end

      // duplicates
      if (ring.accepted.exists(int'(index))) begin
        if (ring.redo.exists(int'(index))) begin
          ring.redo.delete(int'(index));
          if (ring.accepted[int'(index)] != data) fail($sformatf("%s: rewrite differs", where));
        end else if (ring.rewrites_allowed == 0) begin
          fail($sformatf("%s: record written twice", where));
        end else if (ring.accepted[int'(index)] != data) begin
          fail($sformatf("%s: rewrite differs", where));
        end
        return;
      end
      ring.redo.delete(int'(index));
      ring.accepted[int'(index)] = data;

      // payload
      fault = data[22];
      status = data[23];
      rank = data[24];
      count = data[25];
      exponent = data[26];
      edge_mask = data[27];
      if (get_le(data, 16, 4) !== job.tag)
        fail($sformatf("%s: tag %08x", where, get_le(data, 16, 4)));
      if (fault !== job.fault)
        fail($sformatf("%s: fault %02x, expected %02x", where, fault, job.fault));
      if (status[1] !== (fault != 0)) fail($sformatf("%s: status fault bit", where));
      if (get_le(data, 28, 4) !== 0) fail($sformatf("%s: reserved not zero", where));
      if (fault != 0) begin
        for (int i = 24; i < 28; i++)
        if (data[i] != 0) fail($sformatf("%s: byte %0d of a faulted record", where, i));
        for (int i = 32; i < 64; i++)
        if (data[i] != 0) fail($sformatf("%s: peak byte %0d of a faulted record", where, i));
        if (status[0]) fail($sformatf("%s: low rank on a faulted record", where));
        if (status[3:2] != 0) fail($sformatf("%s: weight status on a faulted record", where));
        for (int i = 64; i < data.size(); i++) begin
          if (data[i] != 0) begin
            fail($sformatf("%s: weights byte %0d of a faulted record", where, i));
            break;
          end
        end
        return;
      end
      if (!ring.weights && status[3:2] != 0)
        fail($sformatf("%s: weight status %0d in a ring without WEIGHTS", where, status[3:2]));
      if (ring.weights) check_weights(job, data, where);
      if (job.scene != null) check_estimate(job, data, where);
      else if (job.num_basis > 0)
        check_shape(data, job.num_basis, job.num_angles, job.cw_count, where);
    endfunction

    function automatic real weight_part(logic [15:0] part, int exponent);
      return real'($signed(part)) * (2.0 ** exponent);
    endfunction

    // The weights block against the record's own angles, then bit for bit against the emulation
    // and, for the accuracy figures, against the float model.
    function automatic void check_weights(hd_expect job, const ref bytes_t data,
                                          input string where);
      hd_weights_entry entry = job.wexp;
      int count = data[25];
      logic [1:0] wstatus = data[23][3:2];
      int block = 4 * (max_ch + 1);
      int differ = 0;

      weight_records++;
      if (wstatus == 2'd3) fail($sformatf("%s: weight status 3", where));
      if (count == 0 && wstatus != WeightsNone)
        fail($sformatf("%s: weight status %0d without peaks", where, wstatus));
      if (count > 0 && wstatus == WeightsNone)
        fail($sformatf("%s: weight status none with %0d peaks", where, count));
      for (int k = 0; k < max_angles; k++) begin
        int first = 64 + block * k;
        bit zero_block = wstatus != WeightsOk || k >= count;
        if (get_le(data, first, 4) & 32'hFFFF_FF00)
          fail($sformatf("%s: exponent word of angle %0d has bits above 7:0", where, k));
        for (int i = first; i < first + block; i++) begin
          if (zero_block && data[i] != 0) begin
            fail($sformatf("%s: byte %0d of angle %0d not zero", where, i, k));
            break;
          end
        end
        if (entry != null && !zero_block) begin
          for (int n = entry.num_ch; n < max_ch; n++) begin
            if (get_le(data, first + 4 + 4 * n, 4) != 0)
              fail($sformatf("%s: weight %0d of angle %0d beyond N", where, n, k));
          end
        end
      end
      if (entry == null) return;

      // the angles that the weights steer to, bit for bit
      if (data[24] != entry.rank) fail($sformatf("%s: rank %0d, emulation %0d", where, data[24],
                                                 entry.rank));
      if (count != entry.peak_count)
        fail($sformatf("%s: %0d peaks, emulation %0d", where, count, entry.peak_count));
      for (int p = 0; p < 4; p++) begin
        int index = int'(get_le(data, 32 + 8 * p, 2));
        int offset = int'($signed(16'(get_le(data, 34 + 8 * p, 2))));
        if (index != entry.peak_index[p] || offset != entry.peak_offset[p] ||
            data[27][p] != entry.peak_edge[p][0]) begin
          fail($sformatf(
               "%s: peak %0d at %0d offset %0d, emulation %0d offset %0d",
               where,
               p,
               index,
               offset,
               entry.peak_index[p],
               entry.peak_offset[p]
               ));
        end
      end
      if (wstatus != entry.status)
        fail($sformatf("%s: weight status %0d, emulation %0d", where, wstatus, entry.status));
      foreach (entry.words[i]) begin
        logic [31:0] seen = get_le(data, 64 + 4 * i, 4);
        if (seen !== entry.words[i]) begin
          if (differ == 0) begin
            fail($sformatf(
                 "%s: weights word %0d (angle %0d, slot %0d) %08x, emulation %08x",
                 where,
                 i,
                 i / (max_ch + 1),
                 i % (max_ch + 1),
                 seen,
                 entry.words[i]
                 ));
          end
          differ++;
        end
      end
      if (differ > 1) fail($sformatf("%s: %0d weights words differ in all", where, differ));
      if (wstatus != WeightsOk) return;

      // float model and distortionless response of every vector
      for (int k = 0; k < count && k < entry.peak_count; k++) begin
        int first = 64 + block * k;
        int exponent = int'($signed(data[first]));
        int index = int'(get_le(data, 32 + 8 * k, 2));
        real gain_re = 0.0, gain_im = 0.0, error = 0.0, norm = 0.0, relative, distortion;
        for (int n = 0; n < entry.num_ch; n++) begin
          logic [31:0] word = get_le(data, first + 4 + 4 * n, 4);
          logic [31:0] steer = codebook[index*cb_nmax+n];
          real w_re = weight_part(word[15:0], exponent);
          real w_im = weight_part(word[31:16], exponent);
          real a_re = real'($signed(steer[15:0]));
          real a_im = real'($signed(steer[31:16]));
          real f_re = entry.float_re[k*entry.num_ch+n];
          real f_im = entry.float_im[k*entry.num_ch+n];
          gain_re += w_re * a_re + w_im * a_im;
          gain_im += w_re * a_im - w_im * a_re;
          error += (w_re - f_re) ** 2 + (w_im - f_im) ** 2;
          norm += f_re ** 2 + f_im ** 2;
        end
        relative = norm > 0.0 ? $sqrt(error / norm) : 1.0;
        distortion = $sqrt((gain_re - 1.0) ** 2 + gain_im ** 2);
        weight_vectors++;
        sum_relative += relative;
        if (relative <= 0.01) weights_within++;
        if (relative > worst_relative) worst_relative = relative;
        if (distortion > worst_distortion) worst_distortion = distortion;
        if (distortion > 0.01) begin
          fail($sformatf("%s: angle %0d has |w^H a - 1| = %.5f", where, k, distortion));
        end
      end
    endfunction

    function automatic void check_weights_accuracy(bit judge, bit report);
      real rate = weight_vectors > 0 ? 100.0 * weights_within / weight_vectors : 0.0;
      if (!report && weight_records == 0) return;
      $display("accuracy: %0d weights records, %0d weight vectors against the float model",
               weight_records, weight_vectors);
      if (weight_vectors > 0) begin
        $display(
            "accuracy: %0d of %0d weight vectors within 1%% (%.2f%%, target 99%%), mean %.5f, worst %.5f",
            weights_within, weight_vectors, rate, sum_relative / weight_vectors, worst_relative);
        $display("accuracy: worst |w^H a - 1| %.6f (target 0.01)", worst_distortion);
      end
      if (!judge) return;
      if (weight_vectors == 0) fail("no weight vector compared with the float model");
      if ((weight_vectors - weights_within) * 100 > weight_vectors) begin
        fail($sformatf(
             "%0d of %0d weight vectors beyond 1%% of the float model",
             weight_vectors - weights_within,
             weight_vectors
             ));
      end
    endfunction

    // record structure of a job that ran
    function automatic void check_shape(const ref bytes_t data, input int num_basis,
                                        input int num_angles, input int cw_count,
                                        input string where);
      int count = data[25];
      int rank = data[24];
      logic [7:0] status = data[23];
      logic [7:0] edge_mask = data[27];
      int seen_index[4];
      logic [31:0] seen_score[4];
      int seen_offset[4];

      if (rank > num_basis) fail($sformatf("%s: rank %0d above Kb %0d", where, rank, num_basis));
      if (status[0] !== (rank < num_basis))
        fail($sformatf("%s: low-rank flag against rank", where));
      if (rank == 0 && count != 0) fail($sformatf("%s: peaks at rank 0", where));
      if (count > num_angles) fail($sformatf("%s: %0d peaks", where, count));
      for (int p = 0; p < 4; p++) begin
        seen_index[p]  = int'(get_le(data, 32 + 8 * p, 2));
        seen_offset[p] = int'($signed(16'(get_le(data, 34 + 8 * p, 2))));
        seen_score[p]  = get_le(data, 36 + 8 * p, 4);
        if (p >= count) begin
          if (seen_index[p] != 0 || seen_offset[p] != 0 || seen_score[p] != 0 || edge_mask[p]) begin
            fail($sformatf("%s: peak entry %0d beyond the count is not zero", where, p));
          end
          continue;
        end
        if (seen_index[p] >= cw_count) fail($sformatf("%s: peak index %0d", where, seen_index[p]));
        if (edge_mask[p] !== (seen_index[p] == 0 || seen_index[p] == cw_count - 1)) begin
          fail($sformatf("%s: edge flag of peak %0d", where, p));
        end
        if (edge_mask[p] && seen_offset[p] != 0) fail($sformatf("%s: offset at the edge", where));
        if (seen_offset[p] > 16384 || seen_offset[p] < -16384)
          fail($sformatf("%s: offset beyond 0.5", where));
        if (p > 0 && (seen_score[p] > seen_score[p-1] ||
                      (seen_score[p] == seen_score[p-1] && seen_index[p] < seen_index[p-1]))) begin
          fail($sformatf("%s: peaks out of order", where));
        end
      end
      if (edge_mask[7:4] != 0) fail($sformatf("%s: edge mask bits 7:4", where));
    endfunction

    function automatic void check_estimate(hd_expect job, const ref bytes_t data,
                                           input string where);
      hd_scene scene = job.scene;
      int count = data[25];
      int rank = data[24];
      logic [7:0] status = data[23];
      int seen_index[4];
      int seen_offset[4];
      bit matched = 1;

      if (int'($signed(data[26])) != scene.exponent) begin
        fail($sformatf("%s: exponent %0d, model %0d", where, $signed(data[26]), scene.exponent));
      end
      if (scene.rank_clear) begin
        if (rank != scene.rank) fail($sformatf("%s: rank %0d, model %0d", where, rank, scene.rank));
        if (status[0] !== (scene.rank < scene.num_basis))
          fail($sformatf("%s: low-rank flag", where));
      end
      check_shape(data, scene.num_basis, scene.num_angles, scene.cw_count, where);
      for (int p = 0; p < 4; p++) begin
        seen_index[p]  = int'(get_le(data, 32 + 8 * p, 2));
        seen_offset[p] = int'($signed(16'(get_le(data, 34 + 8 * p, 2))));
      end

      // accuracy figures over scenes that qualify by the model
      if (!scene.qualifies) return;
      qualifying_scenes++;
      if (count != scene.peak_count) matched = 0;
      for (int m = 0; m < scene.peak_count; m++) begin
        bit found = 0;
        for (int p = 0; p < count; p++) begin
          if (seen_index[p] == scene.peak_index[m]) begin
            int delta = seen_offset[p] - scene.peak_offset[m];
            found = 1;
            matched_peaks++;
            if (delta <= OffsetTolerance && delta >= -OffsetTolerance) offsets_within++;
            else
              $display(
                  "note: %s peak %0d offset %0d, model %0d (units of 2^-15 step)",
                  where,
                  seen_index[p],
                  seen_offset[p],
                  scene.peak_offset[m]
              );
          end
        end
        if (!found) matched = 0;
      end
      if (matched) matched_scenes++;
      else begin
        string seen = "", model = "";
        for (int p = 0; p < count; p++) seen = {seen, $sformatf(" %0d", seen_index[p])};
        for (int m = 0; m < scene.peak_count; m++)
        model = {model, $sformatf(" %0d", scene.peak_index[m])};
        $display("note: %s scene %0d peaks%s, model%s", where, scene.id, seen, model);
      end
    endfunction

    // every expected job of the ring has exactly one record
    function automatic void check_complete(int ring_number);
      hd_ring_model ring = rings[ring_number];
      foreach (ring.expected[index]) begin
        if (!ring.accepted.exists(index))
          fail($sformatf("ring %0d index %0d: no record", ring_number, index));
      end
    endfunction

    function automatic void check_accuracy(bit judge);
      real index_rate = qualifying_scenes > 0 ? 100.0 * matched_scenes / qualifying_scenes : 0.0;
      real offset_rate = matched_peaks > 0 ? 100.0 * offsets_within / matched_peaks : 0.0;
      $display("accuracy: peak indices match in %0d of %0d qualifying scenes (%.2f%%, target 99%%)",
               matched_scenes, qualifying_scenes, index_rate);
      $display("accuracy: %0d of %0d matched offsets within 0.05 step (%.2f%%, target 100%%)",
               offsets_within, matched_peaks, offset_rate);
      if (!judge) return;
      if (qualifying_scenes == 0) fail("no qualifying scene");
      if ((qualifying_scenes - matched_scenes) * 100 > qualifying_scenes) begin
        fail($sformatf(
             "peak indices differ from the model in %0d of %0d qualifying scenes",
             qualifying_scenes - matched_scenes,
             qualifying_scenes
             ));
      end
      if (offsets_within != matched_peaks) begin
        fail($sformatf(
             "%0d of %0d matched offsets beyond 0.05 grid step",
             matched_peaks - offsets_within,
             matched_peaks
             ));
      end
    endfunction
  endclass

  // stream check model
  class hd_stream_model;
    int window = 1;
    int skip_limit = 16;
    bit valid = 0;
    logic [15:0] reference = '0;
    int skip = 0;
    int pending = 0;
    bit resync = 0;
    bit resync_maybe = 0;

    function automatic void clear();
      valid = 0;
      skip = 0;
      pending = 0;
    endfunction

    function automatic void add_skip(int count);
      int earlier = skip;
      if (count <= 0) return;
      skip = (skip + count > skip_limit) ? skip_limit : skip + count;
      // a count already at the limit that fails again may or may not raise the source again
      if (skip == skip_limit && earlier < skip_limit) resync = 1;
      else if (skip == skip_limit) resync_maybe = 1;
    endfunction

    // low nibble of the fault code
    function automatic int check(logic [15:0] counter, corrupt_e kind, output bit counter_fails);
      logic [15:0] distance;
      bit counter_ok;
      add_skip(pending);
      pending = 0;
      distance = counter - reference;
      counter_ok = !valid || (distance >= 16'd1 && int'(distance) <= window + skip);
      counter_fails = !counter_ok;
      case (kind)
        CorruptReadError: begin
          counter_fails = 0;
          add_skip(1);
          return 5;
        end
        CorruptCrc: begin
          add_skip(1);
          return 1;
        end
        CorruptId: begin
          add_skip(1);
          return 3;
        end
        CorruptLength: begin
          add_skip(1);
          return 4;
        end
        default: ;
      endcase
      if (counter_ok) begin
        reference = counter;
        valid = 1;
        skip = 0;
        return 0;
      end
      counter_fails = 0;
      if (int'(distance) > window + skip && distance < 16'h8000) begin
        reference = counter;
        skip = 0;
      end else begin
        add_skip(1);
      end
      return 2;
    endfunction
  endclass

  // host counters of one stream
  class hd_counter_source;
    logic [15:0] next;
    int held = -1;

    function new(logic [15:0] first);
      next = first;
    endfunction

    function automatic logic [15:0] pick(int window, bit plain);
      logic [15:0] counter;
      int roll = plain ? 0 : $urandom_range(99);
      if (held >= 0) begin
        counter = 16'(held);
        held = -1;
        return counter;
      end
      if (roll < 84) begin
        counter = next;
        next++;
      end else if (roll < 88) begin
        counter = next + 16'($urandom_range(window - 1));
        next = counter + 16'd1;
      end else if (roll < 91) begin
        counter = next + 16'(window + $urandom_range(3));
        next = counter + 16'd1;
      end else if (roll < 94) begin
        counter = next - 16'd1;
      end else if (roll < 96) begin
        counter = next - 16'd1 - 16'($urandom_range(4, 1));
      end else begin
        counter = next + 16'd1;
        held = int'(next);
        next += 16'd2;
      end
      return counter;
    endfunction
  endclass

  // random job stimulus
  class hd_random_job;
    int ring;
    logic [15:0] index;
    hd_desc_t desc;
    hd_scene scene;
    int content;
    int misalign;
    logic [7:0] config_fault;
    bit alive;
    corrupt_e desc_kind;
    corrupt_e snap_kind;
    logic [15:0] desc_counter;
    logic [15:0] snap_counter;
    longint unsigned desc_addr;
    longint unsigned snap_addr;
    int desc_beats;
    int snap_beats;
    longint unsigned desc_error_addr;
    longint unsigned snap_error_addr;
    int write_errors;
    logic [7:0] fault;
  endclass

  // codebook banks as the host loaded them: content -1 is not selectable
  class hd_bank_model;
    int content[];
    int unsigned ecc_corrected = 0;
    int unsigned ecc_uncorrectable = 0;
    int last_bank = -1;
    int last_address = -1;
    bit last_uncorrectable = 0;

    function new(int banks);
      content = new[banks];
      foreach (content[b]) content[b] = -1;
    endfunction

    function automatic void load_done(int bank, int loaded, bit good);
      content[bank] = good ? loaded : -1;
    endfunction

    function automatic logic [7:0] job_fault(int bank);
      return content[bank] < 0 ? FaultBankInvalid : FaultNone;
    endfunction

    function automatic void corrected(int bank, int address, int reads);
      ecc_corrected += reads;
      last_bank = bank;
      last_address = address;
      last_uncorrectable = 0;
    endfunction

    // the job that read the word is poisoned and the bank waits for a reload
    function automatic void uncorrectable(int bank, int address);
      ecc_uncorrectable++;
      last_bank = bank;
      last_address = address;
      last_uncorrectable = 1;
      content[bank] = -1;
    endfunction
  endclass

  typedef enum int {
    StPass,
    StMismatch,
    StSkip
  } st_outcome_e;

  // self-test counters and the known answer
  class hd_selftest_model;
    logic [31:0] signature;
    bit signature_known = 0;
    int unsigned pass = 0;
    int unsigned mismatch = 0;
    int unsigned skip = 0;
    int unsigned overrun = 0;

    // a poisoned run is a skip, never a mismatch
    function automatic st_outcome_e predict(bit bank_valid, bit object_good,
                                            logic [31:0] expected_signature);
      if (!bank_valid || !object_good) return StSkip;
      if (!signature_known || expected_signature !== signature) return StMismatch;
      return StPass;
    endfunction

    function automatic void count(st_outcome_e outcome);
      case (outcome)
        StPass: pass++;
        StMismatch: mismatch++;
        default: skip++;
      endcase
    endfunction

    function automatic int unsigned source(st_outcome_e outcome);
      return outcome == StMismatch ? FsStMismatch : FsStSkip;
    endfunction

    function automatic int unsigned runs();
      return pass + mismatch + skip;
    endfunction
  endclass

endpackage
