package ang_top_tb_pkg;

  import ang_pkg::*;
  import ang_crypto_pkg::*;
  import ang_ref_pkg::*;

  typedef virtual ang_tb_axi_if axi_vif_t;
  typedef virtual ang_tb_apb_if apb_vif_t;
  typedef virtual ang_tb_ctl_if ctl_vif_t;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  class ang_report;
    int errors;
    string first;
    int limit = 30;

    function void fail(string message);
      errors++;
      if (first == "") first = message;
      if (errors <= limit) $display("ERROR: %s", message);
      if ($test$plusargs("first_error")) begin
        $display("TEST FAILED at the first error");
        $fatal(1, "stopped at the first error");
      end
    endfunction
  endclass

  class ang_txn_queue;
    ang_axi_txn items[$];
  endclass

  // one request at the memory model
  class ang_ddr_req;
    bit [TbIdWidth-1:0] id;
    addr_t addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    int tag;
    longint accept;
    longint ready;
    int beat;
    line_t data[$];
    lanes_t strb[$];
    bit [1:0] resp[$];
    ang_axi_txn origin;

    function int beats();
      return int'(len) + 1;
    endfunction
  endclass

  // memory controller behind m_axi
  class ang_ddr_model;
    axi_vif_t vif;
    ang_mem_image image;
    ang_ref_model model;
    ang_report report;
    int sid_width;

    int latency = 60;
    int jitter;
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int r_valid_percent = 100;
    int b_valid_percent = 100;

    ang_axi_txn expect_ar[$];
    ang_axi_txn expect_aw[$];
    ang_ddr_req arrived_ar[$];
    ang_ddr_req arrived_aw[$];
    ang_ddr_req reads[$];
    ang_ddr_req r_current;
    bit r_presenting;
    ang_ddr_req writes[$];
    line_t w_data[$];
    lanes_t w_strb[$];
    bit w_last[$];
    longint w_time[$];
    ang_ddr_req b_waiting[$];
    ang_ddr_req b_current;
    bit ar_busy_id[int];
    bit aw_busy_id[int];
    int ar_count[4];
    int aw_count[4];

    // reads of these lines wait in memory until the test releases them
    bit held_lines[line_idx_t];

    // reads and write responses of these lines wait in memory once the
    // given number of requests has passed, until release_at
    int held_read_skip[line_idx_t];
    int held_write_skip[line_idx_t];

    function new(axi_vif_t vif, ang_mem_image image, ang_ref_model model, ang_report report,
                 int sid_width);
      this.vif = vif;
      this.image = image;
      this.model = model;
      this.report = report;
      this.sid_width = sid_width;
    endfunction

    function void clear();
      expect_ar.delete();
      expect_aw.delete();
      arrived_ar.delete();
      arrived_aw.delete();
      reads.delete();
      r_current = null;
      r_presenting = 1'b0;
      writes.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      w_time.delete();
      b_waiting.delete();
      b_current = null;
      ar_busy_id.delete();
      aw_busy_id.delete();
    endfunction

    function void set_ideal();
      latency = 60;
      jitter = 0;
      ar_ready_percent = 100;
      aw_ready_percent = 100;
      w_ready_percent = 100;
      r_valid_percent = 100;
      b_valid_percent = 100;
    endfunction

    function void set_stress();
      latency = 20;
      jitter = 40;
      ar_ready_percent = 70;
      aw_ready_percent = 70;
      w_ready_percent = 75;
      r_valid_percent = 80;
      b_valid_percent = 80;
    endfunction

    function void release_held(longint now);
      held_lines.delete();
      foreach (arrived_ar[i]) begin
        if (arrived_ar[i].ready == Never) arrived_ar[i].ready = now + latency;
      end
      foreach (reads[i]) begin
        if (reads[i].ready == Never) reads[i].ready = now + latency;
      end
    endfunction

    function void release_at(longint read_ready, longint write_ready);
      held_read_skip.delete();
      held_write_skip.delete();
      foreach (arrived_ar[i]) begin
        if (arrived_ar[i].ready == Never) arrived_ar[i].ready = read_ready;
      end
      foreach (reads[i]) begin
        if (reads[i].ready == Never) reads[i].ready = read_ready;
      end
      foreach (b_waiting[i]) begin
        if (b_waiting[i].ready == Never) b_waiting[i].ready = write_ready;
      end
    endfunction

    function bit take_hold(ref int skip[line_idx_t], input line_idx_t line);
      if (!skip.exists(line)) return 1'b0;
      if (skip[line] == 0) return 1'b1;
      skip[line]--;
      return 1'b0;
    endfunction

    function bit idle();
      return arrived_ar.size() == 0 && arrived_aw.size() == 0 && reads.size() == 0 &&
             r_current == null && writes.size() == 0 &&
             b_waiting.size() == 0 && b_current == null && w_data.size() == 0;
    endfunction

    function ang_ddr_req capture(bit write);
      ang_ddr_req req;
      req = new();
      if (write) begin
        req.id = vif.awid;
        req.addr = vif.awaddr;
        req.len = vif.awlen;
        req.size = vif.awsize;
        req.burst = vif.awburst;
        req.lock = vif.awlock;
        req.cache = vif.awcache;
        req.prot = vif.awprot;
        req.qos = vif.awqos;
      end else begin
        req.id = vif.arid;
        req.addr = vif.araddr;
        req.len = vif.arlen;
        req.size = vif.arsize;
        req.burst = vif.arburst;
        req.lock = vif.arlock;
        req.cache = vif.arcache;
        req.prot = vif.arprot;
        req.qos = vif.arqos;
      end
      req.tag = int'((req.id >> sid_width) & 3);
      return req;
    endfunction

    function void check_request(ang_ddr_req req, bit write);
      string channel;
      ang_axi_txn expected;
      region_e region;
      channel = write ? "AW" : "AR";
      if (req.tag == 0) begin
        if (write ? expect_aw.size() == 0 : expect_ar.size() == 0) begin
          report.fail($sformatf("m_axi %s: bypass request id %0h addr %0h that was never accepted",
                                channel, req.id, req.addr));
          return;
        end
        expected = write ? expect_aw.pop_front() : expect_ar.pop_front();
        req.origin = expected;
        if (req.id != expected.id || req.addr != expected.addr || req.len != expected.len ||
            req.size != expected.size || req.burst != expected.burst ||
            req.lock != expected.lock || req.cache != expected.cache ||
            req.prot != expected.prot || req.qos != expected.qos) begin
          report.fail($sformatf("m_axi %s: bypass request id %0h addr %0h len %0d size %0d burst %0d differs from %s",
                                channel, req.id, req.addr, req.len, req.size, req.burst,
                                expected.describe()));
        end
        return;
      end
      if (req.len != 0 || req.size != 6 || req.burst != BurstIncr || req.lock != 0 ||
          req.cache != 4'b0011 || req.prot != 0 || req.qos != 0 || req.addr[5:0] != 0) begin
        report.fail($sformatf("m_axi %s: engine request id %0h addr %0h len %0d size %0d burst %0d lock %0d cache %0h prot %0h qos %0h",
                              channel, req.id, req.addr, req.len, req.size, req.burst, req.lock,
                              req.cache, req.prot, req.qos));
      end
      region = model.region_of(req.addr);
      if (req.tag == 2 ? region != RegionMeta
                       : !(region inside {RegionProtected, RegionTable})) begin
        report.fail($sformatf("m_axi %s: class %0d request to %0h in the %s region", channel,
                              req.tag, req.addr, region_name(region)));
      end
      if (write ? aw_busy_id.exists(req.id) : ar_busy_id.exists(req.id)) begin
        report.fail($sformatf("m_axi %s: engine id %0h reused while outstanding", channel,
                              req.id));
      end
      if (write) aw_busy_id[req.id] = 1'b1;
      else ar_busy_id[req.id] = 1'b1;
    endfunction

    // W beats are matched to AWs in AW order
    function void match_writes(longint now);
      ang_ddr_req req;
      longint last;
      while (writes.size() > 0 && w_data.size() >= writes[0].beats() - writes[0].data.size()) begin
        req = writes.pop_front();
        last = now;
        while (req.data.size() < req.beats()) begin
          if (w_last.pop_front() != (req.data.size() == req.beats() - 1)) begin
            report.fail($sformatf("m_axi W: wlast wrong on beat %0d of write id %0h addr %0h",
                                  req.data.size(), req.id, req.addr));
          end
          last = w_time.pop_front();
          req.strb.push_back(w_strb.pop_front());
          req.data.push_back(w_data.pop_front());
        end
        check_write_beats(req);
        req.ready = (last > req.accept ? last : req.accept) + latency;
        if (jitter > 0) req.ready += $urandom_range(jitter, 0);
        if (take_hold(held_write_skip, line_idx_t'(req.addr >> 6))) req.ready = Never;
        b_waiting.push_back(req);
      end
    endfunction

    function void check_write_beats(ang_ddr_req req);
      int mode;
      key_id_t key_id;
      if (req.tag == 0 && req.origin != null) begin
        for (int beat = 0; beat < req.beats(); beat++) begin
          if (req.data[beat] != req.origin.wdata[beat] ||
              req.strb[beat] != req.origin.wstrb[beat]) begin
            report.fail($sformatf("m_axi W: beat %0d of bypass write %s was changed", beat,
                                  req.origin.describe()));
            break;
          end
        end
      end else if (req.tag == 1 || req.tag == 3) begin
        // a partial write to a bypass-mode page keeps its strobes
        model.page_entry(req.addr, mode, key_id);
        if (req.strb[0] != '1 && !(model.region_of(req.addr) == RegionProtected &&
                                   mode == ModeBypass)) begin
          report.fail($sformatf("m_axi W: data line write to %0h with strobes %0h", req.addr,
                                req.strb[0]));
        end
      end
    endfunction

    // memory takes a write just before its B is presented
    function void commit_write(ang_ddr_req req);
      addr_t beat_addr;
      line_idx_t line;
      bit failed;
      failed = 1'b0;
      for (int beat = 0; beat < req.beats(); beat++) begin
        beat_addr = beat_address(req.addr, req.len, req.size, req.burst, beat);
        if (model.take_write_error(line_idx_t'(beat_addr >> 6))) failed = 1'b1;
      end
      req.resp.delete();
      req.resp.push_back(failed ? RespSlvErr : (req.lock ? RespExOkay : RespOkay));
      if (req.tag == 1 || req.tag == 3) begin
        model.observe_data_write(line_idx_t'(req.addr >> 6), req.data[0], failed);
      end
      if (model.watched.exists(line_idx_t'(req.addr >> 6))) begin
        $display("memory: write of watched line %0h at cycle %0d%s", req.addr, vif.cycle,
                 failed ? ", answered with an error" : "");
      end
      if (!failed) begin
        for (int beat = 0; beat < req.beats(); beat++) begin
          beat_addr = beat_address(req.addr, req.len, req.size, req.burst, beat);
          line = line_idx_t'(beat_addr >> 6);
          image.write(line, req.data[beat], req.strb[beat] & beat_lanes(beat_addr, req.size));
        end
        if (req.tag == 2) model.observe_meta_write(req.addr, req.strb[0], req.accept, vif.cycle);
      end else if (req.tag == 2) begin
        model.observe_meta_error(req.addr);
      end
      while (model.monitor_errors.size() > 0) report.fail(model.monitor_errors.pop_front());
    endfunction

    function void sample_read(ang_ddr_req req);
      addr_t beat_addr;
      line_idx_t line;
      int corrupt_bit;
      req.data.delete();
      req.resp.delete();
      for (int beat = 0; beat < req.beats(); beat++) begin
        beat_addr = beat_address(req.addr, req.len, req.size, req.burst, beat);
        line = line_idx_t'(beat_addr >> 6);
        if (model.watched.exists(line)) begin
          $display("memory: read of watched line %0h at cycle %0d", beat_addr, vif.cycle);
        end
        req.data.push_back(image.peek(line));
        corrupt_bit = model.take_read_corrupt(line);
        if (corrupt_bit >= 0) req.data[beat][corrupt_bit] ^= 1'b1;
        req.resp.push_back(model.take_read_error(line) ? RespSlvErr
                                                       : (req.lock ? RespExOkay : RespOkay));
      end
    endfunction

    // oldest of each ID first, then the earliest ready time
    function int pick(ref ang_ddr_req queue[$], input longint now);
      bit seen[int];
      int best;
      best = -1;
      foreach (queue[i]) begin
        if (seen.exists(queue[i].id)) continue;
        seen[queue[i].id] = 1'b1;
        if (queue[i].ready <= now + 1 && (best < 0 || queue[i].ready < queue[best].ready)) begin
          best = i;
        end
      end
      return best;
    endfunction

    task run();
      ang_ddr_req req;
      longint now;
      int index;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          clear();
          vif.arready <= 1'b0;
          vif.awready <= 1'b0;
          vif.wready <= 1'b0;
          vif.rvalid <= 1'b0;
          vif.bvalid <= 1'b0;
          continue;
        end
        now = vif.cycle;

        // Requests are checked one edge after their handshake, because a
        // bypass request can pass the port in the cycle that the initiator
        // side records it.
        while (arrived_ar.size() > 0) begin
          req = arrived_ar.pop_front();
          check_request(req, 1'b0);
          reads.push_back(req);
        end
        while (arrived_aw.size() > 0) begin
          req = arrived_aw.pop_front();
          check_request(req, 1'b1);
          writes.push_back(req);
        end

        // handshakes of this edge
        if (vif.arvalid && vif.arready) begin
          req = capture(1'b0);
          req.accept = now;
          req.ready = now + latency + (jitter > 0 ? $urandom_range(jitter, 0) : 0);
          if (held_lines.exists(line_idx_t'(req.addr >> 6))) req.ready = Never;
          if (take_hold(held_read_skip, line_idx_t'(req.addr >> 6))) req.ready = Never;
          ar_count[req.tag]++;
          arrived_ar.push_back(req);
        end
        if (vif.awvalid && vif.awready) begin
          req = capture(1'b1);
          req.accept = now;
          aw_count[req.tag]++;
          arrived_aw.push_back(req);
        end
        if (vif.wvalid && vif.wready) begin
          w_data.push_back(vif.wdata);
          w_strb.push_back(vif.wstrb);
          w_last.push_back(vif.wlast);
          w_time.push_back(now);
        end
        if (vif.rvalid && vif.rready) begin
          r_presenting = 1'b0;
          r_current.beat++;
          if (r_current.beat == r_current.beats()) begin
            if (r_current.tag != 0) ar_busy_id.delete(r_current.id);
            r_current = null;
          end
        end
        if (vif.bvalid && vif.bready) begin
          if (b_current.tag != 0) aw_busy_id.delete(b_current.id);
          b_current = null;
        end
        match_writes(now);

        // next cycle
        vif.arready <= chance(ar_ready_percent);
        vif.awready <= chance(aw_ready_percent);
        vif.wready <= chance(w_ready_percent);

        if (r_current == null) begin
          index = pick(reads, now);
          if (index >= 0) begin
            r_current = reads[index];
            reads.delete(index);
            sample_read(r_current);
          end
        end
        if (r_current != null && !r_presenting && chance(r_valid_percent)) begin
          r_presenting = 1'b1;
          vif.rid <= r_current.id;
          vif.rdata <= r_current.data[r_current.beat];
          vif.rresp <= r_current.resp[r_current.beat];
          vif.rlast <= r_current.beat == r_current.beats() - 1;
        end
        vif.rvalid <= r_presenting;

        if (b_current == null) begin
          index = pick(b_waiting, now);
          if (index >= 0 && chance(b_valid_percent)) begin
            b_current = b_waiting[index];
            b_waiting.delete(index);
            commit_write(b_current);
            vif.bid <= b_current.id;
            vif.bresp <= b_current.resp[0];
          end
        end
        vif.bvalid <= b_current != null;
      end
    endtask
  endclass

  // the subordinate port, shared by every initiator
  class ang_initiator_port;
    axi_vif_t vif;
    ang_ref_model model;
    ang_ddr_model ddr;
    ang_report report;

    int ar_gap_percent;
    int aw_gap_percent;
    int w_gap_percent;
    int r_ready_percent = 100;
    int b_ready_percent = 100;

    ang_axi_txn ar_queue[$];
    ang_axi_txn aw_queue[$];
    ang_axi_txn ar_current;
    ang_axi_txn aw_current;
    ang_axi_txn w_queue[$];
    int w_beat;
    bit w_presenting;
    ang_txn_queue reads[int];
    ang_txn_queue writes[int];
    ang_axi_txn release_with;
    ang_axi_txn release_write;
    longint release_cycle;
    int reads_outstanding;
    int writes_outstanding;
    longint last_progress;

    // measurements
    longint first_r;
    longint last_r;
    int r_beats;
    longint first_w;
    longint last_w;
    int w_beats;
    int completed;

    function new(axi_vif_t vif, ang_ref_model model, ang_ddr_model ddr, ang_report report);
      this.vif = vif;
      this.model = model;
      this.ddr = ddr;
      this.report = report;
    endfunction

    function void clear();
      ar_queue.delete();
      aw_queue.delete();
      ar_current = null;
      aw_current = null;
      w_queue.delete();
      w_beat = 0;
      w_presenting = 1'b0;
      reads.delete();
      writes.delete();
      reads_outstanding = 0;
      writes_outstanding = 0;
    endfunction

    function void clear_measurements();
      first_r = -1;
      last_r = -1;
      r_beats = 0;
      first_w = -1;
      last_w = -1;
      w_beats = 0;
    endfunction

    function void set_ideal();
      ar_gap_percent = 0;
      aw_gap_percent = 0;
      w_gap_percent = 0;
      r_ready_percent = 100;
      b_ready_percent = 100;
    endfunction

    function void set_stress();
      ar_gap_percent = 30;
      aw_gap_percent = 30;
      w_gap_percent = 25;
      r_ready_percent = 80;
      b_ready_percent = 80;
    endfunction

    function int pending();
      return ar_queue.size() + aw_queue.size() + (ar_current != null) + (aw_current != null) +
             reads_outstanding + writes_outstanding;
    endfunction

    // a stall is counted from the first request pending
    function void push(ang_axi_txn txn);
      if (pending() == 0) last_progress = vif.cycle;
      if (txn.write) aw_queue.push_back(txn);
      else ar_queue.push_back(txn);
    endfunction

    function void accept(ang_axi_txn txn, longint now);
      model.predict(txn, now);
      if (txn.write) begin
        if (txn.bypass) ddr.expect_aw.push_back(txn);
        if (!writes.exists(txn.id)) writes[txn.id] = new();
        writes[txn.id].items.push_back(txn);
        w_queue.push_back(txn);
        writes_outstanding++;
      end else begin
        if (txn.bypass) ddr.expect_ar.push_back(txn);
        if (!reads.exists(txn.id)) reads[txn.id] = new();
        reads[txn.id].items.push_back(txn);
        reads_outstanding++;
      end
      last_progress = now;
    endfunction

    function void take_r(longint now);
      ang_axi_txn txn;
      int beat;
      string message;
      if (!reads.exists(vif.rid) || reads[vif.rid].items.size() == 0) begin
        report.fail($sformatf("s_axi R: beat for id %0h with no read outstanding", vif.rid));
        return;
      end
      txn = reads[vif.rid].items[0];
      beat = txn.beats_done;
      if (beat == 0) txn.first_data_time = now;
      message = model.check_read_beat(txn, beat, vif.rdata, vif.rresp, vif.ruser, now);
      if (message != "") report.fail($sformatf("%s at cycle %0d: %s", txn.describe(), now,
                                               message));
      if (vif.rlast != (beat == txn.beats() - 1)) begin
        report.fail($sformatf("%s: rlast %0d on beat %0d", txn.describe(), vif.rlast, beat));
      end
      txn.rdata.push_back(vif.rdata);
      txn.rresp.push_back(vif.rresp);
      txn.ruser.push_back(vif.ruser);
      txn.beats_done++;
      if (first_r < 0) first_r = now;
      last_r = now;
      r_beats++;
      if (txn.beats_done == txn.beats() || vif.rlast) begin
        txn.done_time = now;
        void'(reads[vif.rid].items.pop_front());
        reads_outstanding--;
        completed++;
      end
    endfunction

    function void take_b(longint now);
      ang_axi_txn txn;
      if (!writes.exists(vif.bid) || writes[vif.bid].items.size() == 0) begin
        report.fail($sformatf("s_axi B: response for id %0h with no write outstanding", vif.bid));
        return;
      end
      txn = writes[vif.bid].items.pop_front();
      if (txn.beats_done != txn.beats()) begin
        report.fail($sformatf("%s: B before all W beats were accepted", txn.describe()));
      end
      txn.bresp = vif.bresp;
      if (vif.bresp != txn.exp_bresp && !(txn.either && vif.bresp == RespSlvErr)) begin
        report.fail($sformatf("%s at cycle %0d: bresp %0d, expected %0d", txn.describe(), now,
                              vif.bresp, txn.exp_bresp));
      end
      txn.done_time = now;
      model.write_done(txn, now);
      writes_outstanding--;
      completed++;
    endfunction

    task run();
      longint now;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          clear();
          // a read presented in the same edge that releases reset
          if (release_with != null && vif.cycle == release_cycle) begin
            ar_current = release_with;
            release_with = null;
            drive_ar(ar_current);
          end
          if (release_write != null && vif.cycle == release_cycle) begin
            aw_current = release_write;
            release_write = null;
            drive_aw(aw_current);
          end
          vif.arvalid <= ar_current != null;
          vif.awvalid <= aw_current != null;
          vif.wvalid <= 1'b0;
          vif.rready <= 1'b0;
          vif.bready <= 1'b0;
          continue;
        end
        now = vif.cycle;

        // handshakes of this edge
        if (vif.arvalid && vif.arready) begin
          accept(ar_current, now);
          ar_current = null;
        end
        if (vif.awvalid && vif.awready) begin
          accept(aw_current, now);
          aw_current = null;
        end
        if (vif.wvalid && vif.wready) begin
          w_presenting = 1'b0;
          w_queue[0].beats_done++;
          if (first_w < 0) first_w = now;
          last_w = now;
          w_beats++;
          if (w_queue[0].beats_done == w_queue[0].beats()) begin
            void'(w_queue.pop_front());
          end
          last_progress = now;
        end
        if (vif.rvalid && vif.rready) begin
          take_r(now);
          last_progress = now;
        end
        if (vif.bvalid && vif.bready) begin
          take_b(now);
          last_progress = now;
        end

        // next cycle
        if (ar_current == null && ar_queue.size() > 0 && !chance(ar_gap_percent)) begin
          ar_current = ar_queue.pop_front();
          drive_ar(ar_current);
        end
        vif.arvalid <= ar_current != null;
        if (aw_current == null && aw_queue.size() > 0 && !chance(aw_gap_percent)) begin
          aw_current = aw_queue.pop_front();
          drive_aw(aw_current);
        end
        vif.awvalid <= aw_current != null;
        if (!w_presenting && w_queue.size() > 0 && !chance(w_gap_percent)) begin
          w_presenting = 1'b1;
          vif.wdata <= w_queue[0].wdata[w_queue[0].beats_done];
          vif.wstrb <= w_queue[0].wstrb[w_queue[0].beats_done];
          vif.wlast <= w_queue[0].beats_done == w_queue[0].beats() - 1;
        end
        vif.wvalid <= w_presenting;
        vif.rready <= chance(r_ready_percent);
        vif.bready <= chance(b_ready_percent);
      end
    endtask

    function void drive_ar(ang_axi_txn txn);
      vif.arid <= txn.id;
      vif.araddr <= txn.addr;
      vif.arlen <= txn.len;
      vif.arsize <= txn.size;
      vif.arburst <= txn.burst;
      vif.arlock <= txn.lock;
      vif.arcache <= txn.cache;
      vif.arprot <= txn.prot;
      vif.arqos <= txn.qos;
    endfunction

    function void drive_aw(ang_axi_txn txn);
      vif.awid <= txn.id;
      vif.awaddr <= txn.addr;
      vif.awlen <= txn.len;
      vif.awsize <= txn.size;
      vif.awburst <= txn.burst;
      vif.awlock <= txn.lock;
      vif.awcache <= txn.cache;
      vif.awprot <= txn.prot;
      vif.awqos <= txn.qos;
    endfunction
  endclass

  class ang_apb_driver;
    apb_vif_t vif;
    ang_report report;
    int wait_states;

    function new(apb_vif_t vif, ang_report report);
      this.vif = vif;
      this.report = report;
    endfunction

    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit slverr);
      int waited;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.pready && waited < 64);
      if (waited != 1) begin
        wait_states++;
        report.fail($sformatf("apb: access to %03h took %0d cycles in its access phase", addr,
                              waited));
      end

      // the outputs are bits, so an X or Z must be caught here before it reads as zero
      if ($isunknown(vif.pready) || $isunknown(vif.pslverr) ||
          (!write && $isunknown(vif.prdata))) begin
        report.fail($sformatf("apb: %s of %03h completed with unknown value (pready %b pslverr %b prdata %08h)",
                              write ? "write" : "read", addr, vif.pready, vif.pslverr,
                              vif.prdata));
      end
      rdata = vif.prdata;
      slverr = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
      bit [31:0] rdata;
      bit slverr;
      access(1'b1, addr, data, strb, rdata, slverr);
      if (slverr) report.fail($sformatf("apb: write to %03h got pslverr", addr));
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      access(1'b0, addr, 32'h0, 4'h0, data, slverr);
      if (slverr) report.fail($sformatf("apb: read of %03h got pslverr", addr));
    endtask

    task expect_read(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        report.fail($sformatf("apb: %s (%03h) reads %08h, expected %08h under mask %08h", what,
                              addr, data, expected, mask));
      end
    endtask
  endclass

  // changes memory behind the engine and tells the model
  class ang_attacker;
    ang_mem_image image;
    ang_ref_model model;

    function new(ang_mem_image image, ang_ref_model model);
      this.image = image;
      this.model = model;
    endfunction

    function void resync_group(addr_t addr);
      addr_t group;
      group = addr & ~addr_t'(511);
      for (int k = 0; k < 8; k++) begin
        model.resync_line(line_idx_t'((group >> 6) + k));
      end
    endfunction

    function void flip_bit(addr_t addr, int bit_index);
      line_t value;
      value = image.peek(line_idx_t'(addr >> 6));
      value[bit_index] = ~value[bit_index];
      image.poke(line_idx_t'(addr >> 6), value);
      model.resync_line(line_idx_t'(addr >> 6));
    endfunction

    function void swap_lines(addr_t first, addr_t second);
      line_t value;
      value = image.peek(line_idx_t'(first >> 6));
      image.poke(line_idx_t'(first >> 6), image.peek(line_idx_t'(second >> 6)));
      image.poke(line_idx_t'(second >> 6), value);
      model.resync_line(line_idx_t'(first >> 6));
      model.resync_line(line_idx_t'(second >> 6));
    endfunction

    // swaps two lines together with their MAC slots
    function void swap_with_macs(addr_t first, addr_t second);
      line_t mac_first;
      line_t mac_second;
      bit [MacWidth-1:0] slot_value;
      swap_lines(first, second);
      mac_first = image.peek(line_idx_t'(model.mac_line_addr(first) >> 6));
      slot_value = mac_first[MacWidth*model.mac_slot(first)+:MacWidth];
      mac_second = image.peek(line_idx_t'(model.mac_line_addr(second) >> 6));
      mac_first[MacWidth*model.mac_slot(first)+:MacWidth] =
          mac_second[MacWidth*model.mac_slot(second)+:MacWidth];
      if (model.mac_line_addr(first) == model.mac_line_addr(second)) begin
        mac_first[MacWidth*model.mac_slot(second)+:MacWidth] = slot_value;
        image.poke(line_idx_t'(model.mac_line_addr(first) >> 6), mac_first);
      end else begin
        mac_second[MacWidth*model.mac_slot(second)+:MacWidth] = slot_value;
        image.poke(line_idx_t'(model.mac_line_addr(first) >> 6), mac_first);
        image.poke(line_idx_t'(model.mac_line_addr(second) >> 6), mac_second);
      end
      resync_group(first);
      resync_group(second);
    endfunction

    // copies a line and its MAC slot to another address
    function void relocate(addr_t from, addr_t to);
      line_t mac_from;
      line_t mac_to;
      int slot_from;
      int slot_to;
      image.poke(line_idx_t'(to >> 6), image.peek(line_idx_t'(from >> 6)));
      mac_from = image.peek(line_idx_t'(model.mac_line_addr(from) >> 6));
      slot_from = model.mac_slot(from);
      slot_to = model.mac_slot(to);
      mac_to = image.peek(line_idx_t'(model.mac_line_addr(to) >> 6));
      mac_to[MacWidth*slot_to+:MacWidth] = mac_from[MacWidth*slot_from+:MacWidth];
      image.poke(line_idx_t'(model.mac_line_addr(to) >> 6), mac_to);
      resync_group(to);
    endfunction

    function line_t snapshot(addr_t addr);
      return image.peek(line_idx_t'(addr >> 6));
    endfunction

    function void restore(addr_t addr, line_t value);
      image.poke(line_idx_t'(addr >> 6), value);
    endfunction
  endclass

  // register offsets, named as in the register header
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegBuild = 12'h004;
  localparam bit [11:0] RegCtrl = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegPbaseLo = 12'h010;
  localparam bit [11:0] RegPbaseHi = 12'h014;
  localparam bit [11:0] RegRange = 12'h018;
  localparam bit [11:0] RegMbaseLo = 12'h020;
  localparam bit [11:0] RegMbaseHi = 12'h024;
  localparam bit [11:0] RegTbaseLo = 12'h028;
  localparam bit [11:0] RegTbaseHi = 12'h02C;
  localparam bit [11:0] RegMdcap = 12'h030;
  localparam bit [11:0] RegCtrsrcLo = 12'h034;
  localparam bit [11:0] RegKeyK1 = 12'h040;
  localparam bit [11:0] RegKeyK2 = 12'h060;
  localparam bit [11:0] RegKeyCtrl = 12'h080;
  localparam bit [11:0] RegKeyStatus = 12'h084;
  localparam bit [11:0] RegIkeyCtrl = 12'h088;
  localparam bit [11:0] RegIkey = 12'h090;
  localparam bit [11:0] RegKeyValidLo = 12'h0A0;
  localparam bit [11:0] RegKeySizeLo = 12'h0A8;
  localparam bit [11:0] RegContainedLo = 12'h0B0;
  localparam bit [11:0] RegRetiredLo = 12'h0B8;
  localparam bit [11:0] RegFailfastCount = 12'h0C0;
  localparam bit [11:0] RegRetryCount = 12'h0C4;
  localparam bit [11:0] RegCmdAddrLo = 12'h100;
  localparam bit [11:0] RegCmdAddrHi = 12'h104;
  localparam bit [11:0] RegCmdDataLo = 12'h108;
  localparam bit [11:0] RegCmdDataHi = 12'h10C;
  localparam bit [11:0] RegCmdArg = 12'h110;
  localparam bit [11:0] RegCmdPush = 12'h114;
  localparam bit [11:0] RegCmdStatus = 12'h118;
  localparam bit [11:0] RegCmdResult = 12'h11C;
  localparam bit [11:0] RegCmdRdataLo = 12'h120;
  localparam bit [11:0] RegCmdRdataHi = 12'h124;
  localparam bit [11:0] RegCmdPop = 12'h128;
  localparam bit [11:0] RegErrStatus = 12'h180;
  localparam bit [11:0] RegErrOverflow = 12'h184;
  localparam bit [11:0] RegErrInfo = 12'h188;
  localparam bit [11:0] RegErrAddrLo = 12'h18C;
  localparam bit [11:0] RegErrAddrHi = 12'h190;
  localparam bit [11:0] RegErrPop = 12'h194;
  localparam bit [11:0] RegIrqStatus = 12'h1A0;
  localparam bit [11:0] RegIrqEnable = 12'h1A4;

  // offsets and constants of the register header, by name
  import "DPI-C" function longint ang_reg_offset(input string name);
  import "DPI-C" function longint ang_reg_constant(input string name);
  import "DPI-C" function longint ang_reg_reset(input string name);
  import "DPI-C" function longint ang_reg_writable(input string name);
  import "DPI-C" function int ang_reg_count();
  import "DPI-C" function longint ang_reg_offset_at(input int index);

  localparam int CodeOk = 0;
  localparam int CodeBadArg = 2;
  localparam int CodeIntegrity = 4;

  // memory map of the tests
  localparam addr_t ProtBase = 48'h1_0000_0000;
  localparam int ProtLog2 = 24;
  localparam addr_t MetaBase = 48'h1_0100_0000;
  localparam addr_t TableBase = ProtBase + 48'h00F0_0000;
  localparam addr_t BypassBase = 48'h0_2000_0000;

  // page numbers in the protected range and the key IDs behind them
  localparam int PageXts128 = 0;
  localparam int PageXts256 = 4;
  localparam int PageWriteOnce = 8;
  localparam int PageContain = 10;
  localparam int PagePolicyOff = 11;
  localparam int PageModeOff = 12;
  localparam int PageNoKey = 13;
  localparam int PageKeySize = 14;
  localparam int PageBypassMode = 15;
  localparam int PageRetire = 16;
  localparam int PageUnset = 20;
  localparam int PageTableReplay = 18;
  localparam int PageWoUninit = 21;
  localparam int PageWoFresh = 24;

  // counter pages of the default build: 32 to 39 under key 40, 40 to 43
  // under key 41, 44 under key 42 (contain), 45 and 46 under key 43, and 47
  // under key 40, never initialized
  localparam int PageCounter = 32;
  localparam int PageCounter256 = 40;
  localparam int PageCounterContain = 44;
  localparam int PageCounterRetire = 45;
  localparam int PageCounterUninit = 47;
  localparam int KeyCounter = 40;
  localparam int KeyCounter256 = 41;
  localparam int KeyCounterContain = 42;
  localparam int KeyCounterRetire = 43;

  class ang_top_env;
    ctl_vif_t ctl;
    axi_vif_t s_vif;
    axi_vif_t m_vif;
    apb_vif_t apb_vif;
    bit tree_build;
    bit aes256_build;
    int sid_width;
    int mcache_kib;
    string test_name;

    ang_report report;
    ang_mem_image image;
    ang_ref_model model;
    ang_ddr_model ddr;
    ang_initiator_port port;
    ang_apb_driver apb;
    ang_attacker attacker;

    addr_t prot_base = ProtBase;
    int prot_log2 = ProtLog2;
    addr_t meta_base = MetaBase;
    addr_t table_base = TableBase;
    bit thrash_ready;

    longint watchdog_cycles = 400000;
    longint stall_cycles = 20000;
    int active_generators;
    int max_outstanding = 24;
    bit stop_generators;
    bit keep_sent;
    ang_axi_txn sent[$];
    ang_axi_txn bypass_writes[$];
    addr_t hot_offsets[$];
    bit pausing;
    bit init_stop;
    ang_axi_txn init_read_list[$];
    ang_axi_txn init_write_list[int];
    longint init_rise;
    int behind_new;
    int behind_total;
    bit ikey_refused;
    bit racing;
    bit racer_running;
    ang_axi_txn racers[$];

    function new(ctl_vif_t ctl, axi_vif_t s_vif, axi_vif_t m_vif, apb_vif_t apb_vif,
                 bit tree_build, bit aes256_build, int sid_width, int mcache_kib);
      this.ctl = ctl;
      this.mcache_kib = mcache_kib;
      this.s_vif = s_vif;
      this.m_vif = m_vif;
      this.apb_vif = apb_vif;
      this.tree_build = tree_build;
      this.aes256_build = aes256_build;
      this.sid_width = sid_width;
      report = new();
      image = new();
      model = new(tree_build, aes256_build, image);
      ddr = new(m_vif, image, model, report, sid_width);
      port = new(s_vif, model, ddr, report);
      apb = new(apb_vif, report);
      attacker = new(image, model);
      hot_offsets = '{12'h000, 12'h040, 12'h080, 12'h1c0};
    endfunction

    function addr_t page_addr(int page);
      return prot_base + addr_t'(page) * 4096;
    endfunction

    // reset and clock control
    task reset_dut(int cycles = 8);
      ctl.rst_n <= 1'b0;
      apb_vif.psel <= 1'b0;
      apb_vif.penable <= 1'b0;
      repeat (cycles) @(posedge ctl.clk);
      model.reset();
      ctl.rst_n <= 1'b1;
      @(posedge ctl.clk);
    endtask

    task cycles(int count);
      repeat (count) @(posedge ctl.clk);
    endtask

    task watchdog();
      longint start;
      start = ctl.cycle;
      forever begin
        @(posedge ctl.clk);
        if (ctl.cycle - start > watchdog_cycles) begin
          finish_test($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
        end
        if (port.pending() > 0 && ctl.rst_n && ctl.cycle - port.last_progress > stall_cycles) begin
          dump_pending();
          finish_test($sformatf("no handshake on s_axi for %0d cycles with %0d requests pending (reads %0d, writes %0d)",
                                stall_cycles, port.pending(), port.reads_outstanding,
                                port.writes_outstanding));
        end
      end
    endtask

    // what the initiators and the memory still hold when traffic stalls
    function void dump_pending();
      foreach (port.reads[id]) begin
        foreach (port.reads[id].items[n]) begin
          $display("stall: outstanding %s accepted at %0d, %0d beats done",
                   port.reads[id].items[n].describe(), port.reads[id].items[n].accept_time,
                   port.reads[id].items[n].beats_done);
        end
      end
      foreach (port.writes[id]) begin
        foreach (port.writes[id].items[n]) begin
          $display("stall: outstanding %s accepted at %0d, %0d W beats taken",
                   port.writes[id].items[n].describe(), port.writes[id].items[n].accept_time,
                   port.writes[id].items[n].beats_done);
        end
      end
      if (port.ar_current != null) $display("stall: AR waiting, %s", port.ar_current.describe());
      if (port.aw_current != null) $display("stall: AW waiting, %s", port.aw_current.describe());
      $display("stall: memory holds %0d reads, %0d writes, %0d B waiting, %0d W beats unmatched",
               ddr.reads.size(), ddr.writes.size(), ddr.b_waiting.size(), ddr.w_data.size());
    endfunction

    task finish_test(string reason = "");
      if (reason != "") report.fail(reason);
      else end_checks();
      if (report.errors == 0) begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED %s: %s (%0d errors)", test_name, report.first, report.errors);
        $fatal(1, "test %s failed", test_name);
      end
    endtask

    // Counter blocks are paired with their MACs once memory has been quiet
    // for a while, because a sweep can still be between two of its lines.
    task end_checks();
      longint quiet;
      longint start;
      int errors;
      if (!tree_build || !ctl.rst_n) return;
      start = ctl.cycle;
      quiet = 0;
      while (quiet < 200 && ctl.cycle - start < 50000) begin
        @(posedge ctl.clk);
        if (port.pending() > 0 || !ddr.idle() || active_generators > 0) quiet = 0;
        else quiet++;
      end
      if (quiet < 200) begin
        report.fail("end of test: memory still busy after 50000 cycles, so counter blocks were not paired with their MACs");
        return;
      end
      errors = model.check_block_macs(10);
      $display("end of test: %0d counter blocks paired with their MACs, %0d with the MAC still on chip, %0d left out, %0d write-once and %0d table-line MACs found",
               model.blocks_paired, model.blocks_held, model.blocks_skipped,
               model.write_once_macs_checked, model.table_macs_checked);
      if (errors != 0) report.fail($sformatf("end of test: %0d counter blocks or MACs in memory do not pair",
                                             errors));
    endtask

    task wait_idle();
      port.last_progress = ctl.cycle;
      while (port.pending() > 0 || !ddr.idle() || active_generators > 0) begin
        @(posedge ctl.clk);
      end
      cycles(4);
    endtask

    // traffic
    function ang_axi_txn make_txn(int initiator, bit write, addr_t addr, int len, int size,
                                  int burst);
      ang_axi_txn txn;
      addr_t beat_addr;
      lanes_t lanes;
      txn = new();
      txn.write = write;
      txn.id = TbIdWidth'((initiator * 16 + $urandom_range(3, 0)) % (1 << sid_width));
      txn.addr = addr;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.cache = $urandom_range(15, 0);
      txn.prot = $urandom_range(7, 0);
      txn.qos = $urandom_range(15, 0);
      txn.origin = $sformatf("initiator %0d", initiator);
      if (write) begin
        for (int beat = 0; beat < len + 1; beat++) begin
          beat_addr = beat_address(addr, len, size, burst, beat);
          lanes = beat_lanes(beat_addr, size);
          txn.wdata.push_back(random_line());
          if (chance(45)) txn.wstrb.push_back(lanes);
          else txn.wstrb.push_back({$urandom(), $urandom()} & lanes);
        end
      end
      return txn;
    endfunction

    function ang_axi_txn random_txn(int initiator, bit write, addr_t page, bit allow_lock);
      int burst;
      int size;
      int len;
      int limit;
      addr_t addr;
      addr_t offset;
      ang_axi_txn txn;
      burst = chance(55) ? BurstIncr : (chance(50) ? BurstWrap : BurstFixed);
      size = chance(50) ? 6 : $urandom_range(5, 0);
      if (chance(20)) offset = hot_offsets[$urandom_range(hot_offsets.size() - 1, 0)];
      else offset = $urandom_range(4095, 0);
      case (burst)
        BurstIncr: begin
          len = chance(75) ? $urandom_range(7, 0) : $urandom_range(31, 8);
          if (chance(85)) offset = (offset >> size) << size;
          limit = int'((4096 - ((offset >> size) << size)) >> size) - 1;
          if (len > limit) len = limit;
        end
        BurstWrap: begin
          len = (2 << $urandom_range(3, 0)) - 1;
          offset = (offset >> size) << size;
        end
        default: begin
          len = $urandom_range(7, 0);
          if (chance(85)) offset = (offset >> size) << size;
        end
      endcase
      addr = page + offset;
      txn = make_txn(initiator, write, addr, len, size, burst);
      if (allow_lock && chance(5)) begin
        txn.len = 0;
        txn.burst = BurstIncr;
        txn.addr = (addr >> size) << size;
        txn.lock = 1'b1;
        while (txn.wdata.size() > 1) begin
          void'(txn.wdata.pop_back());
          void'(txn.wstrb.pop_back());
        end
        if (write) txn.wstrb[0] = beat_lanes(txn.addr, size);
      end
      return txn;
    endfunction

    // an AXI4 rule broken on purpose
    function ang_axi_txn refused_txn(int initiator, bit write, addr_t page);
      ang_axi_txn txn;
      case ($urandom_range(4, 0))
        0: txn = make_txn(initiator, write, page + 12'hfc0, 3, 6, BurstIncr);
        1: txn = make_txn(initiator, write, page + 12'h100, 1, 6, 3);
        2: txn = make_txn(initiator, write, page + 12'h100, 0, 7, BurstIncr);
        3: txn = make_txn(initiator, write, page + 12'h100, 2, 4, BurstWrap);
        default: txn = make_txn(initiator, write, page + 12'h100, 16, 6, BurstFixed);
      endcase
      return txn;
    endfunction

    function bit lines_overlap(ang_axi_txn first, ang_axi_txn second);
      bit touched[line_idx_t];
      for (int beat = 0; beat < first.beats(); beat++) begin
        touched[line_idx_t'(beat_address(first.addr, first.len, first.size, first.burst,
                                         beat) >> 6)] = 1'b1;
      end
      for (int beat = 0; beat < second.beats(); beat++) begin
        if (touched.exists(line_idx_t'(beat_address(second.addr, second.len, second.size,
                                                    second.burst, beat) >> 6))) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Bypass writes to one line from different IDs are ordered by the memory
    // controller alone, so such a pair is never in flight at once.
    function bit bypass_conflict(ang_axi_txn txn);
      for (int i = bypass_writes.size() - 1; i >= 0; i--) begin
        if (bypass_writes[i].done_time >= 0) bypass_writes.delete(i);
      end
      if (!txn.write || model.region_of(txn.addr) != RegionBypass) return 1'b0;
      foreach (bypass_writes[i]) begin
        if (bypass_writes[i].id != txn.id && lines_overlap(bypass_writes[i], txn)) return 1'b1;
      end
      bypass_writes.push_back(txn);
      return 1'b0;
    endfunction

    task send(ang_axi_txn txn);
      while (port.pending() >= max_outstanding) @(posedge ctl.clk);
      if (!stop_generators) begin
        port.push(txn);
        if (keep_sent) sent.push_back(txn);
      end
    endtask

    task send_and_wait(ang_axi_txn txn);
      port.push(txn);
      while (txn.done_time < 0) @(posedge ctl.clk);
    endtask

    // one initiator: pages are drawn from the list, each a 4 KiB page base
    task generate_traffic(int initiator, int count, addr_t pages[$], int write_percent,
                          int refused_percent);
      ang_axi_txn txn;
      addr_t page;
      int tries;
      for (int n = 0; n < count && !stop_generators; n++) begin
        tries = 0;
        do begin
          page = pages[$urandom_range(pages.size() - 1, 0)];
          if (chance(refused_percent)) txn = refused_txn(initiator, chance(write_percent), page);
          else txn = random_txn(initiator, chance(write_percent), page,
                                model.region_of(page) == RegionBypass);
          tries++;
        end while (bypass_conflict(txn) && tries < 20);
        if (tries >= 20) continue;
        send(txn);
        if (chance(20)) cycles($urandom_range(20, 1));
      end
      active_generators--;
    endtask

    task run_traffic(int initiators, int count, addr_t pages[$], int write_percent,
                     int refused_percent);
      active_generators = initiators;
      for (int i = 0; i < initiators; i++) begin
        fork
          automatic int index = i;
          generate_traffic(index, count, pages, write_percent, refused_percent);
        join_none
      end
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
    endtask

    // Every request accepted before KEY_RETIRE completes may fail with type 8,
    // including those already in flight when the command is pushed.
    function void mark_racing(ang_axi_txn txn, int key_id);
      int mode;
      key_id_t page_key;
      if (txn.bypass || txn.decerr || txn.region != RegionProtected) return;
      model.page_entry(txn.addr, mode, page_key);
      if (page_key != key_id) return;
      txn.either = 1'b1;
      foreach (txn.ops[i]) txn.ops[i].either = 1'b1;
    endfunction

    task start_retire(int key_id);
      model.retiring[key_id] = 1'b1;
      foreach (port.reads[id]) begin
        foreach (port.reads[id].items[n]) mark_racing(port.reads[id].items[n], key_id);
      end
      foreach (port.writes[id]) begin
        foreach (port.writes[id].items[n]) mark_racing(port.writes[id].items[n], key_id);
      end
    endtask

    // register helpers
    task read_reg(bit [11:0] addr, output bit [31:0] data);
      apb.read(addr, data);
    endtask

    task poll(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, int limit, string what);
      bit [31:0] data;
      int tries;
      tries = 0;
      do begin
        apb.read(addr, data);
        tries++;
      end while ((data & mask) != value && tries < limit);
      if ((data & mask) != value) begin
        report.fail($sformatf("%s: %03h still reads %08h after %0d polls", what, addr, data,
                              tries));
      end
    endtask

    task command(int opcode, addr_t addr, bit [63:0] data, bit [7:0] mask, int key_id, bit all,
                 int expected_code, output bit [63:0] rdata);
      bit [31:0] value;
      apb.write(RegCmdAddrLo, addr[31:0]);
      apb.write(RegCmdAddrHi, 32'(addr[47:32]));
      apb.write(RegCmdDataLo, data[31:0]);
      apb.write(RegCmdDataHi, data[63:32]);
      apb.write(RegCmdArg, {15'h0, all, 2'b00, 6'(key_id), mask});
      apb.write(RegCmdPush, 32'(opcode));
      poll(RegCmdStatus, 32'h200, 32'h200, 2000, $sformatf("command %0d at %0h", opcode, addr));
      apb.read(RegCmdResult, value);
      if (value[3:0] != opcode || value[11:8] != expected_code) begin
        report.fail($sformatf("command %0d at %0h: result opcode %0d code %0d, expected code %0d",
                              opcode, addr, value[3:0], value[11:8], expected_code));
      end
      apb.read(RegCmdRdataLo, value);
      rdata[31:0] = value;
      apb.read(RegCmdRdataHi, value);
      rdata[63:32] = value;
      apb.write(RegCmdPop, 32'h1);
    endtask

    task table_write(addr_t addr, bit [63:0] data, bit [7:0] mask);
      bit [63:0] unused;
      command(CmdTableWrite, addr, data, mask, 0, 1'b0, CodeOk, unused);
      model.table_write(addr, data, mask);
    endtask

    task page_init(addr_t addr, bit first);
      bit [63:0] unused;
      command(first ? CmdPageInitFirst : CmdPageInitNext, addr, '0, '0, 0, 1'b0, CodeOk, unused);
      model.page_init(addr, first);
    endtask

    task invalidate_pages();
      bit [63:0] unused;
      command(CmdInvalidatePages, '0, '0, '0, 0, 1'b1, CodeOk, unused);
    endtask

    task set_page_entry(int page, int mode, int key_id);
      addr_t entry;
      bit [63:0] data;
      entry = table_base + addr_t'(page);
      data = '0;
      data[8*(page%8)+:8] = {2'(mode), 6'(key_id)};
      table_write(entry & ~addr_t'(7), data, 8'(1 << (page % 8)));
    endtask

    task set_policy(int key_id, bit enable, bit contain, bit key256, bit [3:0] modes);
      bit [63:0] data;
      data = '0;
      data[2:0] = {key256, contain, enable};
      data[11:8] = modes;
      table_write(table_base + (addr_t'(1) << (prot_log2 - 12)) + addr_t'(key_id) * 8, data,
                  8'h03);
    endtask

    task load_key(int key_id, bit aes256);
      bit [KeyWidth-1:0] k1;
      bit [KeyWidth-1:0] k2;
      k1 = random_key(aes256);
      do k2 = random_key(aes256); while (k2 == k1);
      for (int w = 0; w < 8; w++) begin
        apb.write(RegKeyK1 + 4 * w, k1[32*w+:32]);
        apb.write(RegKeyK2 + 4 * w, k2[32*w+:32]);
      end
      apb.write(RegKeyCtrl, {1'b1, 22'h0, aes256, 2'b00, 6'(key_id)});
      poll(RegKeyStatus, 32'h1, 32'h0, 200, $sformatf("key load %0d", key_id));
      apb.expect_read(RegKeyStatus, 32'(ikey_refused) << 10, 32'h402,
                      $sformatf("KEY_STATUS.ERROR and IKEY_ERROR after load %0d", key_id));
      model.load_key(key_id, aes256, k1, k2);
    endtask

    task configure_range(bit lock);
      apb.write(RegPbaseLo, prot_base[31:0]);
      apb.write(RegPbaseHi, 32'(prot_base[47:32]));
      apb.write(RegRange, prot_log2);
      apb.write(RegMbaseLo, meta_base[31:0]);
      apb.write(RegMbaseHi, 32'(meta_base[47:32]));
      apb.write(RegTbaseLo, table_base[31:0]);
      apb.write(RegTbaseHi, 32'(table_base[47:32]));
      model.pbase = prot_base;
      model.range_log2 = prot_log2;
      model.mbase = meta_base;
      model.tbase = table_base;
      if (lock) begin
        apb.write(RegCtrl, 32'h2);
        apb.expect_read(RegStatus, 32'h0, 32'h2, "STATUS.CFG_ERROR after lock");
        apb.expect_read(RegCtrl, 32'h2, 32'h3, "CTRL after lock");
      end
    endtask

    // software bring-up in the documented order
    task bring_up();
      bit [BlockWidth-1:0] ki;
      bit key256;
      string message;
      poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
      configure_range(1'b1);

      ki = random_block();
      ikey_refused = 1'b0;
      apb.expect_read(RegKeyStatus, 32'h0, 32'h700, "KEY_STATUS before the Ki load");
      for (int w = 0; w < 4; w++) apb.write(RegIkey + 4 * w, ki[32*w+:32]);
      apb.write(RegIkeyCtrl, 32'h8000_0000);
      poll(RegKeyStatus, 32'h100, 32'h100, 200, "KEY_STATUS.IKEY_VALID");
      apb.expect_read(RegKeyStatus, 32'h100, 32'h700, "KEY_STATUS after the Ki load");
      model.load_integrity_key(ki);

      key256 = aes256_build;
      load_key(1, 1'b0);
      load_key(2, key256);
      load_key(3, 1'b0);
      load_key(4, 1'b0);
      load_key(5, 1'b0);
      load_key(7, 1'b0);
      load_key(8, 1'b0);
      load_key(9, key256);
      load_key(10, 1'b0);
      if (tree_build) begin
        load_key(KeyCounter, 1'b0);
        load_key(KeyCounter256, key256);
        load_key(KeyCounterContain, 1'b0);
        load_key(KeyCounterRetire, 1'b0);
      end

      // table pages, one 32 KiB group here
      for (int page = 0; page <= (1 << (prot_log2 - 24)); page++) begin
        page_init(table_base + addr_t'(page) * 4096, page == 0);
      end

      set_policy(1, 1'b1, 1'b0, 1'b0, 4'b0010);
      set_policy(2, 1'b1, 1'b0, key256, 4'b0010);
      set_policy(3, 1'b1, 1'b0, 1'b0, 4'b1000);
      set_policy(4, 1'b0, 1'b0, 1'b0, 4'b0010);
      set_policy(5, 1'b1, 1'b0, 1'b0, 4'b1000);
      set_policy(6, 1'b1, 1'b0, 1'b0, 4'b0010);
      set_policy(7, 1'b1, 1'b0, 1'b1, 4'b0010);
      set_policy(8, 1'b1, 1'b0, 1'b0, 4'b0011);
      set_policy(9, 1'b1, 1'b1, 1'b0, 4'b1000);
      set_policy(10, 1'b1, 1'b0, 1'b0, 4'b0010);
      set_page_table();
      if (tree_build) begin
        set_policy(KeyCounter, 1'b1, 1'b0, 1'b0, 4'b0100);
        set_policy(KeyCounter256, 1'b1, 1'b0, key256, 4'b0100);
        set_policy(KeyCounterContain, 1'b1, 1'b1, 1'b0, 4'b0100);
        set_policy(KeyCounterRetire, 1'b1, 1'b0, 1'b0, 4'b0100);
        set_counter_pages();
      end

      page_init(page_addr(PageWriteOnce), 1'b0);
      page_init(page_addr(PageWriteOnce + 1), 1'b0);
      page_init(page_addr(PageContain), 1'b0);
      if (tree_build) begin
        for (int page = PageCounter; page < PageCounterUninit; page++) begin
          page_init(page_addr(page), page % 8 == 0);
        end
      end

      apb.write(RegCtrl, 32'h3);
      apb.expect_read(RegCtrl, 32'h3, 32'h3, "CTRL after enable");
      model.enable = 1'b1;
      if (tree_build) begin
        message = model.counter_self_check(KeyCounter);
        if (message != "") report.fail({"model: ", message});
      end
    endtask

    task set_page_table();
      bit [63:0] data;
      bit [7:0] entry[24];
      for (int page = 0; page < 24; page++) entry[page] = 8'h00;
      for (int page = PageXts128; page < PageXts128 + 4; page++) entry[page] = {2'd1, 6'd1};
      for (int page = PageXts256; page < PageXts256 + 4; page++) entry[page] = {2'd1, 6'd2};
      entry[PageWriteOnce] = {2'd3, 6'd3};
      entry[PageWriteOnce + 1] = {2'd3, 6'd3};
      entry[PageContain] = {2'd3, 6'd9};
      entry[PagePolicyOff] = {2'd1, 6'd4};
      entry[PageModeOff] = {2'd1, 6'd5};
      entry[PageNoKey] = {2'd1, 6'd6};
      entry[PageKeySize] = {2'd1, 6'd7};
      entry[PageBypassMode] = {2'd0, 6'd8};
      entry[PageRetire] = {2'd1, 6'd10};
      entry[PageRetire + 1] = {2'd1, 6'd10};
      for (int dword = 0; dword < 3; dword++) begin
        for (int b = 0; b < 8; b++) data[8*b+:8] = entry[8*dword+b];
        table_write(table_base + addr_t'(dword) * 8, data, 8'hff);
      end
    endtask

    function int counter_key(int page);
      if (page < PageCounter256 || page == PageCounterUninit) return KeyCounter;
      if (page < PageCounterContain) return KeyCounter256;
      if (page == PageCounterContain) return KeyCounterContain;
      return KeyCounterRetire;
    endfunction

    task set_counter_pages();
      bit [63:0] data;
      for (int page = PageCounter; page < PageCounter + 16; page++) begin
        data[8*(page%8)+:8] = {2'd2, 6'(counter_key(page))};
        if (page % 8 == 7) table_write(table_base + addr_t'(page & ~7), data, 8'hff);
      end
    endtask

    // error log against the model, oldest first
    task check_log(string what);
      bit [31:0] info;
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      bit [31:0] count;
      log_entry_t entry;
      addr_t addr;
      apb.read(RegErrStatus, count);
      if (count[4:0] != model.log_expected.size()) begin
        report.fail($sformatf("%s: error log holds %0d entries, expected %0d", what, count[4:0],
                              model.log_expected.size()));
      end
      for (int n = 0; n < int'(count[4:0]); n++) begin
        apb.read(RegErrInfo, info);
        apb.read(RegErrAddrLo, addr_lo);
        apb.read(RegErrAddrHi, addr_hi);
        addr = {addr_hi[15:0], addr_lo};
        if (model.log_expected.size() > 0) begin
          entry = model.log_expected.pop_front();
          if (!info[31] || info[3:0] != entry.err_type || info[4] != entry.cause_write ||
              info[15] != entry.key_valid || (entry.key_valid && info[13:8] != entry.key_id) ||
              addr != entry.addr) begin
            report.fail($sformatf("%s: log entry %0d is type %0d cause %0d key %0d/%0d addr %0h, expected type %0d cause %0d key %0d/%0d addr %0h",
                                  what, n, info[3:0], info[4], info[15], info[13:8], addr,
                                  entry.err_type, entry.cause_write, entry.key_valid,
                                  entry.key_id, entry.addr));
          end
        end else begin
          report.fail($sformatf("%s: unexpected log entry type %0d cause %0d key %0d addr %0h",
                                what, info[3:0], info[4], info[13:8], addr));
        end
        apb.write(RegErrPop, 32'h1);
      end
      model.log_emptied();
      apb.expect_read(RegErrStatus, 32'h0, 32'h1f, {what, ": ERR_STATUS after popping"});
      apb.expect_read(RegErrInfo, 32'h0, 32'hffff_ffff, {what, ": ERR_INFO of an empty log"});
    endtask

    // Under concurrent traffic the engine logs events in the order it finds
    // them, and a full log keeps whichever came first, so entries are matched
    // to the expected events in any order and only the total is exact.
    task check_log_any(string what);
      bit [31:0] info;
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      bit [31:0] count;
      bit [31:0] overflow;
      addr_t addr;
      bit found;
      log_entry_t entry;
      apb.read(RegErrStatus, count);
      apb.read(RegErrOverflow, overflow);
      apb.write(RegErrOverflow, 32'h0);
      model.overflow_count = 0;
      if (int'(count[4:0]) + int'(overflow[15:0]) != model.log_all.size()) begin
        report.fail($sformatf("%s: %0d log entries and %0d lost, expected %0d events", what,
                              count[4:0], overflow[15:0], model.log_all.size()));
      end
      for (int n = 0; n < int'(count[4:0]); n++) begin
        apb.read(RegErrInfo, info);
        apb.read(RegErrAddrLo, addr_lo);
        apb.read(RegErrAddrHi, addr_hi);
        addr = {addr_hi[15:0], addr_lo};
        found = 1'b0;
        foreach (model.log_all[k]) begin
          entry = model.log_all[k];
          if (info[3:0] == entry.err_type && info[4] == entry.cause_write &&
              info[15] == entry.key_valid && (!entry.key_valid || info[13:8] == entry.key_id) &&
              addr == entry.addr) begin
            model.log_all.delete(k);
            found = 1'b1;
            break;
          end
        end
        if (!found) begin
          report.fail($sformatf("%s: log entry type %0d cause %0d key %0d/%0d addr %0h matches no expected event",
                                what, info[3:0], info[4], info[15], info[13:8], addr));
        end
        apb.write(RegErrPop, 32'h1);
      end
      model.log_emptied();
    endtask

    task check_image(string what);
      int errors;
      errors = model.check_image(10);
      if (errors != 0) report.fail($sformatf("%s: %0d lines of memory differ from the model",
                                             what, errors));
    endtask

    // tests
    task run(string name, string report_name);
      test_name = report_name;
      ctl.rst_n <= 1'b0;
      fork
        ddr.run();
        port.run();
        watchdog();
      join_none
      reset_dut();
      case (name)
        "bypass_smoke": test_bypass_smoke();
        "bypass_random": test_bypass_random();
        "xts_random": test_xts_random();
        "long_bursts": test_long_bursts();
        "perf": test_perf();
        "reset": test_reset();
        "random_state": test_random_state();
        "errors": test_errors();
        "attacker": test_attacker();
        "key_retire": test_key_retire();
        "bypass_interleave": test_bypass_interleave();
        "read_after_write": test_read_after_write();
        "walk_lock_sets": test_walk_lock_sets();
        "write_error": test_write_error();
        "read_errors": test_read_errors();
        "first_cycle": test_first_cycle();
        "error_log": test_error_log();
        "register_rules": test_register_rules();
        "write_once": test_write_once();
        "write_once_retry": test_write_once_retry();
        "tamper_write": test_tamper_write();
        "replay": test_replay();
        "page_init_xts": test_page_init_traffic(1'b0);
        "page_init_write_once": test_page_init_traffic(1'b1);
        "page_init_w_order": test_page_init_w_order();
        "key_retire_reload": test_key_retire_reload();
        "write_once_perf": test_write_once_perf();
        "hot_read": test_hot_read();
        "table_race": test_table_race();
        default: begin
          bit found;
          run_tree_case(name, found);
          if (!found) run_sweep_case(name, found);
          if (!found) run_plan_case(name, found);
          if (!found) run_extra_case(name, found);
          if (!found) run_progress_case(name, found);
          if (!found) run_lane_case(name, found);
          if (!found) run_wait_case(name, found);
          if (!found) run_progress2_case(name, found);
          if (!found) run_read_mix_case(name, found);
          if (!found) run_gap_case(name, found);
          if (!found) run_progress3_case(name, found);
          if (!found) run_port_rules_case(name, found);
          if (!found) run_lock_pressure_case(name, found);
          if (!found) run_lock_order_case(name, found);
          if (!found) run_line_spread_case(name, found);
          if (!found) run_lock_chain_case(name, found);
          if (!found) run_write_cap_case(name, found);
          if (!found) run_reg_reset_case(name, found);
          if (!found) report.fail($sformatf("unknown test '%s'", name));
        end
      endcase
      finish_test();
    endtask

    task test_bypass_smoke();
      ang_axi_txn txn;
      bit [31:0] value;
      apb.expect_read(RegId, 32'h414E_4701, 32'hffff_ffff, "ID");
      apb.expect_read(RegBuild, {8'h0, 8'(tree_build ? mcache_kib : 0), 3'h0, 5'(sid_width), 6'h0,
                                 aes256_build, tree_build}, 32'hffff_ffff, "BUILD");
      poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
      apb.expect_read(RegStatus, 32'h4, 32'hffff_ffff, "STATUS after the key sweep");
      apb.expect_read(RegCtrl, 32'h0, 32'hffff_ffff, "CTRL after reset");
      apb.expect_read(RegCtrsrcLo, 32'h1, 32'hffff_ffff, "CTRSRC_LO after reset");

      // directed bursts of each kind, each read back
      send_and_wait(make_txn(0, 1'b1, BypassBase + 12'h000, 0, 6, BurstIncr));
      send_and_wait(make_txn(0, 1'b0, BypassBase + 12'h000, 0, 6, BurstIncr));
      send_and_wait(make_txn(1, 1'b1, BypassBase + 12'h103, 5, 2, BurstIncr));
      send_and_wait(make_txn(1, 1'b0, BypassBase + 12'h100, 7, 2, BurstIncr));
      send_and_wait(make_txn(2, 1'b1, BypassBase + 12'h230, 7, 4, BurstWrap));
      send_and_wait(make_txn(2, 1'b0, BypassBase + 12'h210, 15, 4, BurstWrap));
      send_and_wait(make_txn(3, 1'b1, BypassBase + 12'h300, 3, 3, BurstFixed));
      send_and_wait(make_txn(3, 1'b0, BypassBase + 12'h300, 3, 3, BurstFixed));
      txn = make_txn(0, 1'b0, BypassBase + 12'h400, 0, 3, BurstIncr);
      txn.lock = 1'b1;
      send_and_wait(txn);
      txn = make_txn(0, 1'b1, BypassBase + 12'h400, 0, 3, BurstIncr);
      txn.lock = 1'b1;
      txn.wstrb[0] = beat_lanes(txn.addr, 3);
      send_and_wait(txn);
      send_and_wait(make_txn(1, 1'b1, BypassBase + 12'hf00, 3, 6, BurstIncr));
      send_and_wait(make_txn(1, 1'b0, BypassBase + 12'hec0, 7, 5, BurstIncr));
      send_and_wait(refused_txn(2, 1'b0, BypassBase));
      send_and_wait(refused_txn(2, 1'b1, BypassBase));
      wait_idle();
      check_image("bypass smoke");
    endtask

    task test_bypass_random();
      addr_t pages[$];
      ddr.set_stress();
      port.set_stress();
      for (int page = 0; page < 6; page++) pages.push_back(BypassBase + addr_t'(page) * 4096);
      model.read_error[line_idx_t'((BypassBase + 12'h840) >> 6)] = 1'b1;
      run_traffic(4, 150, pages, 50, 3);
      check_image("bypass random");
      $display("bypass random: %0d bursts completed, m_axi AR %0d AW %0d", port.completed,
               ddr.ar_count[0], ddr.aw_count[0]);
    endtask

    task test_xts_random();
      addr_t pages[$];
      bit [31:0] value;
      bring_up();
      check_log("after bring-up");
      ddr.set_stress();
      port.set_stress();
      for (int page = 0; page < 3; page++) pages.push_back(BypassBase + addr_t'(page) * 4096);
      for (int page = 0; page < 3; page++) pages.push_back(page_addr(PageXts128 + page));
      for (int page = 0; page < 3; page++) pages.push_back(page_addr(PageXts256 + page));
      run_traffic(4, 120, pages, 50, 0);
      check_image("xts random");
      check_log("xts random");
      apb.expect_read(RegFailfastCount, 32'h0, 32'hffff, "FAILFAST_COUNT");
      $display("xts random: %0d bursts completed, m_axi AR by class %0d/%0d/%0d/%0d, AW %0d/%0d/%0d/%0d",
               port.completed, ddr.ar_count[0], ddr.ar_count[1], ddr.ar_count[2],
               ddr.ar_count[3], ddr.aw_count[0], ddr.aw_count[1], ddr.aw_count[2],
               ddr.aw_count[3]);
    endtask

    task test_long_bursts();
      ang_axi_txn txn;
      bring_up();
      ddr.set_stress();
      port.set_stress();
      port.w_gap_percent = 40;
      max_outstanding = 16;
      active_generators = 0;
      for (int n = 0; n < 6; n++) begin
        send(make_txn(0, 1'b1, page_addr(PageXts128 + n % 4), 63, 6, BurstIncr));
        send(make_txn(1, 1'b1, BypassBase + addr_t'(n % 4) * 4096, 255, 4, BurstIncr));
        send(make_txn(2, 1'b1, page_addr(PageXts256 + n % 4), 127, 5, BurstIncr));
        send(make_txn(3, 1'b0, page_addr(PageXts128 + (n + 1) % 4), 63, 6, BurstIncr));
        send(make_txn(3, 1'b0, BypassBase + addr_t'((n + 2) % 4) * 4096, 63, 6, BurstIncr));
      end
      wait_idle();
      check_image("long bursts");
      check_log("long bursts");
    endtask

    // stream of full-line bursts, measured over the R or W beats
    task stream(bit write, int first_page, string label, real target);
      real rate;
      longint start;
      ang_axi_txn txn;
      port.clear_measurements();
      // the targets are stated for full-line bursts, so every strobe is set
      for (int n = 0; n < 32; n++) begin
        txn = make_txn(n % 4, write, page_addr(first_page + n % 4), 63, 6, BurstIncr);
        if (write) foreach (txn.wstrb[beat]) txn.wstrb[beat] = '1;
        send(txn);
      end
      wait_idle();
      if (write) rate = real'(port.w_beats) / real'(port.last_w - port.first_w + 1);
      else rate = real'(port.r_beats) / real'(port.last_r - port.first_r + 1);
      $display("measure: %s %0.3f beats per cycle over %0d beats (target at least %0.2f)", label,
               rate, write ? port.w_beats : port.r_beats, target);
      if (rate < target) report.fail($sformatf("%s: %0.3f beats per cycle, target %0.2f", label,
                                               rate, target));
    endtask

    task first_beat(int page, string label, int target);
      ang_axi_txn txn;
      int worst;
      int extra;
      worst = 0;
      for (int n = 0; n < 4; n++) begin
        txn = make_txn(0, 1'b0, page_addr(page) + addr_t'(n) * 64 + 12'h400, 0, 6, BurstIncr);
        send_and_wait(txn);
        extra = int'(txn.first_data_time - txn.accept_time) - ddr.latency;
        if (extra > worst) worst = extra;
        cycles(40);
      end
      $display("measure: %s first beat %0d cycles over memory latency (target at most %0d)",
               label, worst, target);
      if (worst > target) report.fail($sformatf("%s: first beat %0d cycles over memory, target %0d",
                                                label, worst, target));
    endtask

    task test_perf();
      bring_up();
      ddr.set_ideal();
      port.set_ideal();
      max_outstanding = 64;
      for (int page = 0; page < 4; page++) begin
        send_and_wait(make_txn(0, 1'b0, page_addr(PageXts128 + page), 0, 6, BurstIncr));
        send_and_wait(make_txn(0, 1'b0, page_addr(PageXts256 + page), 0, 6, BurstIncr));
      end
      stream(1'b0, PageXts128, "xts read AES-128", 0.95);
      stream(1'b1, PageXts128, "xts write AES-128", 0.95);
      first_beat(PageXts128, "xts read AES-128", 14);
      if (aes256_build) begin
        stream(1'b0, PageXts256, "xts read AES-256", 0.95);
        stream(1'b1, PageXts256, "xts write AES-256", 0.95);
        first_beat(PageXts256, "xts read AES-256", 18);
      end
      check_image("perf");
      check_log("perf");
    endtask

    // every ready and valid output is low while reset is asserted
    task check_quiet_in_reset();
      if (s_vif.awready !== 1'b0 || s_vif.wready !== 1'b0 || s_vif.arready !== 1'b0 ||
          s_vif.rvalid !== 1'b0 || s_vif.bvalid !== 1'b0 || m_vif.awvalid !== 1'b0 ||
          m_vif.wvalid !== 1'b0 || m_vif.arvalid !== 1'b0 || m_vif.rready !== 1'b0 ||
          m_vif.bready !== 1'b0 || apb_vif.pready !== 1'b0 || apb_vif.irq !== 1'b0) begin
        report.fail($sformatf("reset: outputs not low in reset (s aw/w/ar ready %b%b%b, r/b valid %b%b, m aw/w/ar valid %b%b%b, r/b ready %b%b, pready %b irq %b)",
                              s_vif.awready, s_vif.wready, s_vif.arready, s_vif.rvalid,
                              s_vif.bvalid, m_vif.awvalid, m_vif.wvalid, m_vif.arvalid,
                              m_vif.rready, m_vif.bready, apb_vif.pready, apb_vif.irq));
      end
    endtask

    // reset asserted under traffic, held while the ports are checked quiet;
    // the generators and the model stop with it
    task reset_in_traffic(string name);
      $display("%s: asserted at cycle %0d with %0d requests pending", name, ctl.cycle,
               port.pending());
      ctl.rst_n <= 1'b0;
      apb_vif.psel <= 1'b0;
      apb_vif.penable <= 1'b0;
      cycles(1);
      for (int n = 0; n < 6; n++) begin
        @(posedge ctl.clk);
        check_quiet_in_reset();
      end
      stop_generators = 1'b1;
      while (active_generators > 0) @(posedge ctl.clk);
      stop_generators = 1'b0;
      model.reset();
      bypass_writes.delete();
    endtask

    task test_reset();
      addr_t pages[$];
      ang_axi_txn txn;
      bit [31:0] value;
      bring_up();
      ddr.set_stress();
      port.set_stress();
      for (int page = 0; page < 2; page++) pages.push_back(BypassBase + addr_t'(page) * 4096);
      for (int page = 0; page < 2; page++) pages.push_back(page_addr(PageXts128 + page));
      active_generators = 2;
      fork
        generate_traffic(0, 400, pages, 50, 0);
        generate_traffic(1, 400, pages, 50, 0);
      join_none
      cycles(1500);

      // reset in mid-traffic; generators stop with it
      apb.write(RegIrqEnable, 32'h3);
      reset_in_traffic("reset");

      // first cycle after reset: a bypass read and an APB read of ID
      txn = make_txn(0, 1'b0, BypassBase + 12'h040, 0, 6, BurstIncr);
      port.release_with = txn;
      port.release_cycle = ctl.cycle + 2;
      do @(posedge ctl.clk); while (ctl.cycle != port.release_cycle);
      ctl.rst_n <= 1'b1;
      $display("reset: released at cycle %0d", ctl.cycle);
      apb_vif.psel <= 1'b1;
      apb_vif.penable <= 1'b0;
      apb_vif.pwrite <= 1'b0;
      apb_vif.paddr <= RegId;
      @(posedge ctl.clk);
      apb_vif.penable <= 1'b1;
      @(posedge ctl.clk);
      if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h414E_4701) begin
        report.fail($sformatf("reset: APB read of ID in the first cycle after reset gave pready %b data %08h",
                              apb_vif.pready, apb_vif.prdata));
      end
      apb_vif.psel <= 1'b0;
      apb_vif.penable <= 1'b0;
      while (txn.done_time < 0) @(posedge ctl.clk);
      if (txn.accept_time > ctl.cycle) report.fail("reset: first read never accepted");
      apb.expect_read(RegCtrl, 32'h0, 32'hffff_ffff, "CTRL after reset");
      apb.expect_read(RegIrqEnable, 32'h0, 32'hffff_ffff, "IRQ_ENABLE after reset");
      apb.expect_read(RegErrStatus, 32'h0, 32'hffff_ffff, "ERR_STATUS after reset");
      apb.expect_read(RegKeyValidLo, 32'h0, 32'hffff_ffff, "KEY_VALID_LO after reset");

      // full service again after a second bring-up
      bring_up();
      pages.delete();
      pages.push_back(BypassBase + 48'h2000);
      pages.push_back(page_addr(PageXts128 + 2));
      pages.push_back(page_addr(PageXts128 + 3));
      run_traffic(2, 60, pages, 50, 0);
      check_image("after reset");
      check_log("after reset");
    endtask

    task test_random_state();
      addr_t pages[$];
      bring_up();
      pages.push_back(BypassBase);
      pages.push_back(page_addr(PageXts128));
      pages.push_back(page_addr(PageXts256));
      run_traffic(2, 40, pages, 50, 2);
      check_image("random state");
      check_log("random state");
    endtask

    // single accesses with their log entries
    task access_line(bit write, addr_t addr, int initiator = 0);
      ang_axi_txn txn;
      txn = make_txn(initiator, write, addr, 0, 6, BurstIncr);
      if (write) txn.wstrb[0] = '1;
      send_and_wait(txn);
    endtask

    task test_errors();
      ang_axi_txn txn;
      bit [31:0] value;
      addr_t line;
      poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");

      // range decoded but not enabled
      configure_range(1'b0);
      access_line(1'b0, page_addr(PageXts128) + 12'h100);
      access_line(1'b1, page_addr(PageXts128) + 12'h140);
      access_line(1'b0, BypassBase + 12'h100);
      apb.write(RegCtrl, 32'h1);
      apb.expect_read(RegCtrl, 32'h0, 32'h3, "CTRL.ENABLE refused while unlocked");
      apb.expect_read(RegStatus, 32'h2, 32'h2, "STATUS.CFG_ERROR after a refused enable");
      reset_dut();
      bring_up();
      check_log("bring-up");
      apb.write(RegIrqEnable, 32'h1);

      // table and metadata regions, broken AXI rules
      access_line(1'b0, table_base + 12'h040);
      access_line(1'b1, table_base + 12'h040);
      access_line(1'b0, meta_base + 12'h200);
      access_line(1'b1, meta_base + 12'h200);
      for (int n = 0; n < 5; n++) begin
        send_and_wait(refused_txn(1, n % 2, page_addr(PageXts128)));
        send_and_wait(refused_txn(1, n % 2, BypassBase));
      end
      check_log("region refusals");
      if (apb_vif.irq !== 1'b0) report.fail("irq_o set with an empty log");

      // policy refusals, each logged
      access_line(1'b0, page_addr(PagePolicyOff));
      access_line(1'b1, page_addr(PagePolicyOff) + 12'h040);
      access_line(1'b0, page_addr(PageModeOff));
      access_line(1'b0, page_addr(PageKeySize));
      access_line(1'b0, page_addr(PageBypassMode));
      access_line(1'b1, page_addr(PageBypassMode));
      access_line(1'b0, page_addr(PageUnset));
      cycles(2);
      if (apb_vif.irq !== 1'b1) report.fail("irq_o not set with ERR enabled and a full log");
      apb.expect_read(RegIrqStatus, 32'h1, 32'h3, "IRQ_STATUS with entries in the log");
      check_log("policy refusals");
      cycles(2);
      if (apb_vif.irq !== 1'b0) report.fail("irq_o still set after the log was emptied");

      // a key never loaded fails fast and is logged once
      apb.write(RegFailfastCount, 32'h0);
      access_line(1'b0, page_addr(PageNoKey));
      access_line(1'b0, page_addr(PageNoKey) + 12'h080);
      access_line(1'b1, page_addr(PageNoKey) + 12'h0c0);
      apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
      check_log("key not loaded");

      // memory error on a data read
      line = page_addr(PageXts128 + 1) + 12'h200;
      model.read_error[line_idx_t'(line >> 6)] = 1'b1;
      access_line(1'b0, line);
      model.read_error.delete();
      access_line(1'b0, line);
      check_log("memory error");

      // write-once lines take one write
      txn = make_txn(0, 1'b1, page_addr(PageWriteOnce) + 12'h010, 1, 4, BurstIncr);
      send_and_wait(txn);
      access_line(1'b0, page_addr(PageWriteOnce));
      access_line(1'b1, page_addr(PageWriteOnce));
      access_line(1'b0, page_addr(PageWriteOnce));
      access_line(1'b1, page_addr(PageWriteOnce) + 12'h040);
      access_line(1'b0, page_addr(PageWriteOnce) + 12'h040);
      access_line(1'b0, page_addr(PageWriteOnce) + 12'h080);
      send_and_wait(make_txn(2, 1'b1, page_addr(PageWriteOnce) + 12'h0f0, 3, 4, BurstWrap));
      check_log("write-once");
      check_image("errors");
      apb.expect_read(RegErrOverflow, 32'h0, 32'hffff, "ERR_OVERFLOW");
    endtask

    task test_attacker();
      addr_t base;
      addr_t table_line;
      line_t old_data;
      line_t old_mac;
      bit [31:0] value;
      bit [63:0] rdata;
      bring_up();
      base = page_addr(PageWriteOnce + 1);
      for (int k = 0; k < 6; k++) access_line(1'b1, base + addr_t'(k) * 64);

      // bit flip, splice and relocation on write-once lines
      attacker.flip_bit(base, 77);
      access_line(1'b0, base);
      attacker.swap_lines(base + 12'h040, base + 12'h080);
      access_line(1'b0, base + 12'h040);
      access_line(1'b0, base + 12'h080);
      attacker.relocate(base + 12'h0c0, base + 12'h200);
      access_line(1'b0, base + 12'h200);
      access_line(1'b0, base + 12'h0c0);
      check_log("write-once tampering");
      apb.expect_read(RegContainedLo, 32'h0, 32'hffff_ffff, "CONTAINED_LO under continue");

      // replay of a line with its MAC line is not caught in the minimal build
      old_data = attacker.snapshot(base + 12'h300);
      old_mac = attacker.snapshot(model.mac_line_addr(base + 12'h300));
      access_line(1'b1, base + 12'h300);
      attacker.restore(base + 12'h300, old_data);
      attacker.restore(model.mac_line_addr(base + 12'h300), old_mac);
      attacker.resync_group(base + 12'h300);
      access_line(1'b0, base + 12'h300);
      access_line(1'b1, base + 12'h300);
      access_line(1'b0, base + 12'h300);
      check_log("write-once replay");

      // containment under a policy with contain set
      attacker.flip_bit(page_addr(PageContain) + 12'h100, 3);
      apb.write(RegFailfastCount, 32'h0);
      access_line(1'b0, page_addr(PageContain) + 12'h100);
      access_line(1'b0, page_addr(PageContain) + 12'h140);
      access_line(1'b0, page_addr(PageContain) + 12'h180);
      access_line(1'b1, page_addr(PageContain) + 12'h1c0);
      apb.expect_read(RegContainedLo, 32'h1 << 9, 32'hffff_ffff, "CONTAINED_LO after failure");
      apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
      check_log("containment");

      // table line tampering is caught on the next walk
      table_line = table_base;
      old_data = attacker.snapshot(table_line);
      attacker.flip_bit(table_line + 12'h010, 200);
      invalidate_pages();
      access_line(1'b0, page_addr(PageXts128));
      command(CmdTableRead, table_line, '0, '0, 0, 1'b0, CodeIntegrity, rdata);
      model.expect_log(ErrTableWalk, 1'b0, 1'b0, 0, table_line);
      check_log("table bit flip");
      attacker.restore(table_line, old_data);
      model.resync_line(line_idx_t'(table_line >> 6));
      invalidate_pages();
      access_line(1'b0, page_addr(PageXts128));

      // relocation of a table line with its MAC
      old_data = attacker.snapshot(table_line);
      old_mac = attacker.snapshot(model.mac_line_addr(table_line));
      attacker.relocate(table_line + 12'h040, table_line);
      invalidate_pages();
      access_line(1'b0, page_addr(PageXts128) + 12'h040);
      check_log("table relocation");
      attacker.restore(table_line, old_data);
      attacker.restore(model.mac_line_addr(table_line), old_mac);
      attacker.resync_group(table_line);

      // replay of a table line: the old entry comes back unnoticed
      old_data = attacker.snapshot(table_line);
      old_mac = attacker.snapshot(model.mac_line_addr(table_line));
      set_page_entry(PageUnset, 1, 1);
      invalidate_pages();
      access_line(1'b1, page_addr(PageUnset));
      access_line(1'b0, page_addr(PageUnset));
      attacker.restore(table_line, old_data);
      attacker.restore(model.mac_line_addr(table_line), old_mac);
      attacker.resync_group(table_line);
      invalidate_pages();
      access_line(1'b0, page_addr(PageUnset));
      check_log("table replay");
    endtask

    task test_key_retire();
      addr_t pages[$];
      longint running;
      longint done;
      bring_up();
      ddr.set_stress();
      port.set_stress();
      for (int n = 0; n < 4; n++) access_line(1'b1, page_addr(PageRetire) + addr_t'(n) * 64);
      pages.push_back(page_addr(PageRetire));
      pages.push_back(page_addr(PageRetire + 1));
      pages.push_back(page_addr(PageXts128));
      keep_sent = 1'b1;
      active_generators = 2;
      fork
        generate_traffic(0, 60, pages, 0, 0);
        generate_traffic(1, 60, pages, 100, 0);
      join_none
      cycles(300);
      start_retire(10);
      retire_timed(10, running, done);
      model.retire_key(10);
      model.retiring[10] = 1'b0;
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
      keep_sent = 1'b0;
      apb.expect_read(RegKeyValidLo, 32'h0, 32'h1 << 10, "KEY_VALID bit 10 after retirement");
      apb.expect_read(RegRetiredLo, 32'h1 << 10, 32'hffff_ffff, "RETIRED_LO after retirement");
      drain_retire_log(10, running, done);
      sent.delete();
      apb.write(RegFailfastCount, 32'h0);
      model.failfast_count = 0;
      access_line(1'b0, page_addr(PageRetire) + 12'h100);
      access_line(1'b1, page_addr(PageRetire) + 12'h140);
      access_line(1'b0, page_addr(PageRetire + 1));
      apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
      check_log("after retirement");
      access_line(1'b0, page_addr(PageXts128) + 12'h100);
      check_log("other key");
    endtask

    // bypass writes between long protected bursts
    task w_pauses();
      while (pausing) begin
        cycles($urandom_range(600, 200));
        port.w_gap_percent = 95;
        cycles($urandom_range(200, 50));
        port.w_gap_percent = 40;
      end
    endtask

    function ang_axi_txn bypass_write(int slot, int len, int size);
      ang_axi_txn txn;
      txn = make_txn(1, 1'b1, BypassBase + addr_t'(slot % 8) * 4096, len, size, BurstIncr);
      txn.id = 16;
      return txn;
    endfunction

    task test_bypass_interleave();
      bring_up();
      ddr.set_stress();
      ddr.w_ready_percent = 50;
      port.set_stress();
      port.w_gap_percent = 40;
      max_outstanding = 32;
      pausing = 1'b1;
      fork
        w_pauses();
      join_none

      // protected AW ahead of the bypass AW
      for (int n = 0; n < 6; n++) begin
        send(make_txn(0, 1'b1, page_addr(PageXts128 + n % 4), 63, 6, BurstIncr));
        send(bypass_write(n, 63, 6));
        send(make_txn(0, 1'b1, page_addr(PageXts256 + n % 4), 127, 5, BurstIncr));
        send(bypass_write(n + 1, 0, 6));
        send(make_txn(0, 1'b1, page_addr(PageWriteOnce + 1) + addr_t'(n) * 64, 0, 6,
                      BurstIncr));
      end
      wait_idle();
      check_image("protected first");

      // bypass AW ahead of the protected AW
      for (int n = 0; n < 6; n++) begin
        send(bypass_write(n + 2, 255, 4));
        send(make_txn(0, 1'b1, page_addr(PageXts128 + (n + 1) % 4), 63, 6, BurstIncr));
        send(make_txn(0, 1'b1, page_addr(PageXts256 + (n + 2) % 4), 63, 6, BurstIncr));
        send(bypass_write(n + 3, 3, 6));
      end
      wait_idle();
      pausing = 1'b0;
      check_image("bypass first");
      check_log("bypass interleave");
      $display("bypass interleave: %0d bursts completed, m_axi AW bypass %0d engine %0d",
               port.completed, ddr.aw_count[0], ddr.aw_count[1] + ddr.aw_count[3]);
    endtask

    // reads right behind writes to the same line
    task raw_lane(int lane, int rounds);
      ang_axi_txn write;
      ang_axi_txn first;
      ang_axi_txn second;
      ang_axi_txn after;
      addr_t addr;
      line_t written;
      for (int n = 0; n < rounds; n++) begin
        addr = page_addr(PageXts128 + lane % 4) + addr_t'((lane * 7 + n % 3) % 64) * 64;
        write = make_txn(lane % 4, 1'b1, addr, 0, 6, BurstIncr);
        if (chance(70)) write.wstrb[0] = '1;
        port.push(write);
        while (write.accept_time < 0) @(posedge ctl.clk);
        written = model.latest(line_idx_t'(addr >> 6)).data;

        // right behind the write, then behind that read
        first = make_txn((lane + 1) % 4, 1'b0, addr, 0, 6, BurstIncr);
        port.push(first);
        while (first.done_time < 0) @(posedge ctl.clk);
        second = make_txn((lane + 2) % 4, 1'b0, addr, 0, 6, BurstIncr);
        port.push(second);
        while (second.done_time < 0 || write.done_time < 0) @(posedge ctl.clk);
        behind_total++;
        if (first.rdata[0] == written) behind_new++;
        if (first.rdata[0] == written && second.rdata[0] != written) begin
          report.fail($sformatf("read after write: line %0h, a read accepted at cycle %0d returned older data than the read accepted at cycle %0d",
                                addr, second.accept_time, first.accept_time));
        end

        // accepted right after the write's B
        after = make_txn((lane + 3) % 4, 1'b0, addr, 0, 6, BurstIncr);
        port.push(after);
        while (after.done_time < 0) @(posedge ctl.clk);
        if (after.rresp[0] != RespOkay || after.rdata[0] != written) begin
          report.fail($sformatf("read after write: line %0h read accepted %0d cycles after the B returned resp %0d data %0h, expected %0h",
                                addr, after.accept_time - write.done_time, after.rresp[0],
                                after.rdata[0], written));
        end
      end
      active_generators--;
    endtask

    task test_read_after_write();
      bring_up();
      ddr.set_stress();
      ddr.latency = 10;
      ddr.jitter = 80;
      port.set_stress();
      port.ar_gap_percent = 0;
      port.aw_gap_percent = 0;
      max_outstanding = 64;
      active_generators = 6;
      for (int lane = 0; lane < 6; lane++) begin
        fork
          automatic int index = lane;
          raw_lane(index, 25);
        join_none
      end
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
      check_image("read after write");
      check_log("read after write");
      $display("measure: read after write, %0d of %0d reads right behind a write returned its data",
               behind_new, behind_total);
    endtask

    // walks and user reads on one lock set
    task test_walk_lock_sets();
      addr_t range_base[6];
      addr_t table_line;
      addr_t line_addr;
      line_idx_t first_line;
      int residue;
      bit [63:0] unused_rdata;
      bring_up();
      for (int range = 1; range <= 5; range++) begin
        range_base[range] = prot_base + addr_t'(range) * 48'h4_0000;
        for (int dword = 0; dword < 8; dword++) begin
          table_write(table_base + addr_t'(range) * 64 + addr_t'(dword) * 8,
                      {8{2'd1, 6'(range % 2 ? 1 : 2)}}, 8'hff);
        end
      end
      invalidate_pages();
      command(CmdInvalidatePolicies, '0, '0, '0, 0, 1'b1, CodeOk, unused_rdata);
      max_outstanding = 200;

      // four walks held by slow memory
      $display("walk lock sets: caches invalidated at cycle %0d", ctl.cycle);
      ddr.latency = 400;
      for (int range = 1; range <= 4; range++) begin
        send(make_txn(range - 1, 1'b0, range_base[range] + addr_t'(range) * 4096, 0, 6,
                      BurstIncr));
      end
      cycles(20);

      // Lock-set indexing is not visible at the ports. Lines whose index
      // matches the table line's in its low eight bits share its set under any
      // low-bit index of up to 256 sets, and full-page bursts cover every set.
      table_line = model.page_entry_addr(range_base[5]) & ~addr_t'(63);
      first_line = line_idx_t'(range_base[5] >> 6);
      residue = int'((line_idx_t'(table_line >> 6) - first_line) & 255);
      for (int k = 0; k < 16; k++) begin
        line_addr = range_base[5] + addr_t'(residue + 256 * k) * 64;
        send(make_txn(k % 4, 1'b0, line_addr, 0, 6, BurstIncr));
      end
      for (int page = 0; page < 8; page++) begin
        send(make_txn(page % 4, 1'b0, range_base[5] + addr_t'(page * 8 + 1) * 4096, 63, 6,
                      BurstIncr));
      end
      wait_idle();
      $display("walk lock sets: first round done at cycle %0d", ctl.cycle);
      ddr.latency = 60;

      // the same again under random latency and reordering, caches cold
      invalidate_pages();
      ddr.set_stress();
      for (int range = 1; range <= 4; range++) begin
        send(make_txn(range - 1, 1'b0, range_base[range] + addr_t'(range) * 8192, 0, 6,
                      BurstIncr));
      end
      for (int k = 0; k < 16; k++) begin
        line_addr = range_base[5] + addr_t'(residue + 256 * k) * 64;
        send(make_txn(k % 4, 1'b1, line_addr, 0, 6, BurstIncr));
        send(make_txn((k + 1) % 4, 1'b0, line_addr, 0, 6, BurstIncr));
      end
      wait_idle();
      check_image("walk lock sets");
      check_log("walk lock sets");
    endtask

    // data writes that get an error B
    task test_write_error();
      addr_t line;
      addr_t burst;
      line_t old_data;
      ang_axi_txn txn;
      ang_axi_txn reader;
      bring_up();
      ddr.set_stress();
      port.set_stress();

      // one line, full and partial
      line = page_addr(PageXts128 + 1) + 12'h300;
      access_line(1'b1, line);
      old_data = model.latest(line_idx_t'(line >> 6)).data;
      model.write_error[line_idx_t'(line >> 6)] = 1'b1;
      access_line(1'b1, line);
      txn = make_txn(2, 1'b1, line + 12'h010, 1, 4, BurstIncr);
      txn.wstrb[0] = beat_lanes(line + 12'h010, 4);
      txn.wstrb[1] = beat_lanes(line + 12'h020, 4);
      send_and_wait(txn);
      model.write_error.delete();
      check_log("write error");

      // memory still holds the old ciphertext, which decrypts to the old data
      model.resync_line(line_idx_t'(line >> 6));
      reader = make_txn(1, 1'b0, line, 0, 6, BurstIncr);
      send_and_wait(reader);
      if (reader.rresp[0] != RespOkay || reader.ruser[0] || reader.rdata[0] != old_data) begin
        report.fail($sformatf("write error: read of %0h after the failed write returned resp %0d poison %0d data %0h, expected the old data %0h",
                              line, reader.rresp[0], reader.ruser[0], reader.rdata[0],
                              old_data));
      end

      // one failing line in a burst, the others stay written
      burst = page_addr(PageXts256 + 1) + 12'h400;
      model.write_error[line_idx_t'((burst + 12'h080) >> 6)] = 1'b1;
      send_and_wait(make_txn(0, 1'b1, burst, 3, 6, BurstIncr));
      model.write_error.delete();
      model.resync_line(line_idx_t'((burst + 12'h080) >> 6));
      send_and_wait(make_txn(1, 1'b0, burst, 3, 6, BurstIncr));
      check_log("write error in a burst");

      // many lines outstanding, the failing one late in the second burst
      max_outstanding = 16;
      line = page_addr(PageXts128 + 2) + 12'hfc0;
      model.write_error[line_idx_t'(line >> 6)] = 1'b1;
      send(make_txn(0, 1'b1, page_addr(PageXts128 + 1), 63, 6, BurstIncr));
      send(make_txn(1, 1'b1, page_addr(PageXts128 + 2), 63, 6, BurstIncr));
      send(make_txn(2, 1'b1, page_addr(PageXts128 + 3), 63, 6, BurstIncr));
      wait_idle();
      model.write_error.delete();
      model.resync_line(line_idx_t'(line >> 6));
      check_log("write error among outstanding lines");
      send_and_wait(make_txn(3, 1'b0, page_addr(PageXts128 + 2) + 12'hf00, 3, 6, BurstIncr));

      // a write-once line, whose next read returns the new data or fails its check
      line = page_addr(PageWriteOnce + 1) + 12'h5c0;
      model.write_error[line_idx_t'(line >> 6)] = 1'b1;
      access_line(1'b1, line);
      model.write_error.delete();
      model.either_read[line_idx_t'(line >> 6)] = 1'b1;
      reader = make_txn(1, 1'b0, line, 0, 6, BurstIncr);
      send_and_wait(reader);
      if (reader.rresp[0] == RespSlvErr) model.expect_log(ErrDataMac, 1'b0, 1'b1, 3, line);
      model.line_bad[line_idx_t'(line >> 6)] = 1'b1;
      check_log("write error on a write-once line");
      check_image("write error");
    endtask

    // memory errors on data reads and on the MAC line of a write-once read
    task test_read_errors();
      addr_t base;
      addr_t line;
      line_idx_t mac_line;
      ang_axi_txn txn;
      bring_up();
      port.set_stress();

      // data lines, in a burst that mixes OKAY and failed lines
      base = page_addr(PageXts128 + 3) + 12'h200;
      model.read_error[line_idx_t'((base + 12'h040) >> 6)] = 1'b1;
      send_and_wait(make_txn(0, 1'b0, base, 3, 6, BurstIncr));
      send_and_wait(make_txn(1, 1'b0, base + 12'h030, 7, 3, BurstIncr));
      model.read_error.delete();
      check_log("data read errors");

      // one error response is not retried
      line = page_addr(PageXts256 + 2) + 12'h7c0;
      model.read_error_budget[line_idx_t'(line >> 6)] = 1;
      access_line(1'b0, line);
      access_line(1'b0, line);
      check_log("single data read error");

      // write-once lines
      base = page_addr(PageWriteOnce) + 12'h800;
      for (int k = 0; k < 8; k++) access_line(1'b1, base + addr_t'(k) * 64);
      model.read_error[line_idx_t'((base + 12'h040) >> 6)] = 1'b1;
      access_line(1'b0, base + 12'h040);
      model.read_error.delete();
      access_line(1'b0, base + 12'h040);
      check_log("write-once data read error");

      // MAC-line errors, where the MAC line is fetched for every read; the
      // default build caches it, and its test covers metadata fetch errors
      if (tree_build) begin
        check_image("read errors");
        return;
      end

      // MAC line failing once passes on the retry
      apb.write(RegRetryCount, 32'h0);
      model.retry_count = 0;
      mac_line = line_idx_t'(model.mac_line_addr(base) >> 6);
      model.read_error_budget[mac_line] = 1;
      access_line(1'b0, base + 12'h080);
      apb.expect_read(RegRetryCount, 32'(model.retry_count), 32'hffff, "RETRY_COUNT");
      check_log("MAC line error once");

      // MAC line failing twice fails the read
      model.read_error[mac_line] = 1'b1;
      access_line(1'b0, base + 12'h0c0);
      send_and_wait(make_txn(2, 1'b0, base + 12'h100, 1, 6, BurstIncr));
      model.read_error.delete();
      check_log("MAC line error");
      access_line(1'b0, base + 12'h0c0);
      apb.expect_read(RegContainedLo, 32'h0, 32'hffff_ffff, "CONTAINED_LO under continue");
      check_log("after MAC line error");
      check_image("read errors");
    endtask

    // the first cycle after reset, before any configuration
    task test_first_cycle();
      ang_axi_txn reader;
      ang_axi_txn writer;
      for (int round = 0; round < 3; round++) begin
        if (round > 0) begin
          bring_up();
          access_line(1'b1, page_addr(PageXts128) + 12'h040);
        end
        ctl.rst_n <= 1'b0;
        apb_vif.psel <= 1'b0;
        apb_vif.penable <= 1'b0;
        cycles(4);
        model.reset();
        bypass_writes.delete();
        case (round)
          0: begin
            reader = make_txn(0, 1'b0, BypassBase + 12'h080, 0, 6, BurstIncr);
            writer = make_txn(1, 1'b1, BypassBase + 12'h0c0, 1, 6, BurstIncr);
          end
          1: begin
            reader = make_txn(0, 1'b0, page_addr(PageXts128) + 12'h040, 0, 6, BurstIncr);
            writer = make_txn(1, 1'b1, page_addr(PageXts128) + 12'h080, 0, 6, BurstIncr);
          end
          default: begin
            reader = make_txn(0, 1'b0, page_addr(PageWriteOnce) + 12'h100, 3, 4, BurstIncr);
            writer = make_txn(1, 1'b1, BypassBase + 12'h100, 0, 5, BurstIncr);
          end
        endcase
        port.release_with = reader;
        port.release_write = writer;
        port.release_cycle = ctl.cycle + 2;
        do @(posedge ctl.clk); while (ctl.cycle != port.release_cycle);
        ctl.rst_n <= 1'b1;
        @(posedge ctl.clk);
        if (s_vif.arready !== 1'b1 || s_vif.awready !== 1'b1) begin
          report.fail($sformatf("first cycle: arready %b awready %b in the first cycle after reset (round %0d)",
                                s_vif.arready, s_vif.awready, round));
        end
        while (reader.done_time < 0 || writer.done_time < 0) @(posedge ctl.clk);
        if (!reader.bypass || !writer.bypass) begin
          report.fail("first cycle: the model decoded a protected access before configuration");
        end
        wait_idle();
        check_log($sformatf("first cycle, round %0d", round));
      end

      // protected accesses while locked and disabled
      poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
      configure_range(1'b1);
      access_line(1'b0, page_addr(PageXts128) + 12'h040);
      access_line(1'b1, page_addr(PageXts128) + 12'h080);
      access_line(1'b0, BypassBase + 12'h0c0);
      check_log("locked and disabled");
      check_image("first cycle");
    endtask

    // error log overflow and the interrupt
    task expect_irq(bit value, string what);
      // irq_o is registered behind the register write, so it changes at the
      // second edge after the access phase
      @(posedge ctl.clk);
      if (apb_vif.irq !== !value) begin
        report.fail($sformatf("irq: %s, irq_o %b one cycle after the write, expected %b", what,
                              apb_vif.irq, !value));
      end
      @(posedge ctl.clk);
      if (apb_vif.irq !== value) begin
        report.fail($sformatf("irq: %s, irq_o %b two cycles after the write, expected %b", what,
                              apb_vif.irq, value));
      end
    endtask

    task test_error_log();
      bit [63:0] rdata;
      bring_up();
      check_log("bring-up");
      apb.expect_read(RegIrqStatus, 32'h0, 32'hffff_ffff, "IRQ_STATUS with nothing pending");

      // 20 logged refusals, 16 kept
      for (int n = 0; n < 20; n++) begin
        access_line(n % 3 == 0, page_addr(PagePolicyOff) + addr_t'(n) * 64);
      end
      apb.expect_read(RegErrStatus, 32'd16, 32'h1f, "ERR_STATUS with a full log");
      apb.expect_read(RegErrOverflow, 32'(model.overflow_count), 32'hffff, "ERR_OVERFLOW");
      apb.expect_read(RegIrqStatus, 32'h1, 32'hffff_ffff, "IRQ_STATUS with a full log");
      if (apb_vif.irq !== 1'b0) report.fail("irq: irq_o set while IRQ_ENABLE is 0");

      // a fail-fast event lost to the full log counts as logged
      apb.write(RegFailfastCount, 32'h0);
      model.failfast_count = 0;
      access_line(1'b0, page_addr(PageNoKey) + 12'h100);
      apb.expect_read(RegErrOverflow, 32'(model.overflow_count), 32'hffff, "ERR_OVERFLOW");

      // the enable, set and cleared with a full log
      apb.write(RegIrqEnable, 32'h1);
      expect_irq(1'b1, "ERR enabled");
      apb.write(RegIrqEnable, 32'h2);
      expect_irq(1'b0, "ERR disabled");
      apb.write(RegIrqEnable, 32'h1);
      expect_irq(1'b1, "ERR enabled again");

      // WC clears the overflow count and the log keeps its entries
      apb.write(RegErrOverflow, 32'h0);
      model.overflow_count = 0;
      apb.expect_read(RegErrOverflow, 32'h0, 32'hffff, "ERR_OVERFLOW after a write");
      check_log("full log");
      cycles(2);
      if (apb_vif.irq !== 1'b0) report.fail("irq: irq_o set after the log was emptied");
      access_line(1'b0, page_addr(PageNoKey) + 12'h140);
      apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
      access_line(1'b0, page_addr(PagePolicyOff));
      cycles(2);
      if (apb_vif.irq !== 1'b1) report.fail("irq: irq_o clear with ERR enabled and a log entry");
      check_log("after overflow");
      apb.expect_read(RegErrOverflow, 32'h0, 32'hffff, "ERR_OVERFLOW after draining");

      // the command cause follows CMD_STATUS.DONE
      apb.write(RegIrqEnable, 32'h2);
      apb.write(RegCmdArg, 32'h1_0000);
      apb.write(RegCmdPush, 32'(CmdInvalidatePolicies));
      poll(RegCmdStatus, 32'h200, 32'h200, 2000, "invalidation done");
      apb.expect_read(RegIrqStatus, 32'h2, 32'hffff_ffff, "IRQ_STATUS with a command done");
      if (apb_vif.irq !== 1'b1) report.fail("irq: irq_o clear with CMD enabled and a result");
      apb.write(RegCmdPop, 32'h1);
      expect_irq(1'b0, "command popped");
      apb.expect_read(RegIrqStatus, 32'h0, 32'hffff_ffff, "IRQ_STATUS after the pop");
      apb.write(RegIrqEnable, 32'h0);
    endtask

    // a register write under a byte strobe, read back against the lanes written
    task strobe_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit [31:0] fields,
                      inout bit [31:0] value, input string what);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) value[8*b+:8] = data[8*b+:8];
      end
      value &= fields;
      apb.write(addr, data, strb);
      apb.expect_read(addr, value, 32'hffff_ffff, $sformatf("%s after a write under strobe %04b",
                                                            what, strb));
    endtask

    // an AES-128 key in K1 and K2, with random words 4 to 7 that the load must not use
    task stage_key(output bit [KeyWidth-1:0] k1, output bit [KeyWidth-1:0] k2);
      k1 = random_key(1'b0);
      do k2 = random_key(1'b0); while (k2 == k1);
      for (int w = 0; w < 8; w++) begin
        apb.write(RegKeyK1 + 4 * w, w < 4 ? k1[32*w+:32] : $urandom());
        apb.write(RegKeyK2 + 4 * w, w < 4 ? k2[32*w+:32] : $urandom());
      end
    endtask

    task expect_key_slots(bit [31:0] valid, bit [31:0] size, string what);
      apb.expect_read(RegKeyValidLo, valid, 32'hffff_ffff, {"KEY_VALID_LO ", what});
      apb.expect_read(RegKeySizeLo, size, 32'hffff_ffff, {"KEY_SIZE_LO ", what});
      apb.expect_read(RegKeyStatus, 32'h100, 32'h703, {"KEY_STATUS ", what});
    endtask

    task test_register_rules();
      bit [31:0] value;
      bit [31:0] valid;
      bit [31:0] data;
      bit [63:0] rdata;
      bit [KeyWidth-1:0] k1;
      bit [KeyWidth-1:0] k2;
      addr_t line;

      // strobed lanes of the range registers before the lock
      poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
      apb.expect_read(RegKeyStatus, 32'h0, 32'hffff_ffff, "KEY_STATUS after reset");
      value = 32'h0;
      strobe_write(RegTbaseLo, 32'hffff_ffff, 4'b1111, 32'hffff_f000, value, "TBASE_LO");
      strobe_write(RegTbaseLo, 32'h0000_0000, 4'b1010, 32'hffff_f000, value, "TBASE_LO");
      strobe_write(RegTbaseLo, 32'h0000_0000, 4'b0000, 32'hffff_f000, value, "TBASE_LO");
      value = 32'h0;
      strobe_write(RegRange, 32'h0000_0018, 4'b1110, 32'h3f, value, "RANGE");
      strobe_write(RegRange, 32'hffff_ff18, 4'b0001, 32'h3f, value, "RANGE");
      apb.write(RegRange, 32'h0);

      bring_up();
      expect_key_slots(32'h0000_07be, aes256_build ? 32'h0000_0204 : 32'h0, "after bring-up");

      // RW registers with fields in several bytes
      value = 32'h0;
      strobe_write(RegCmdArg, 32'h0001_2a5c, 4'b1111, 32'h0001_3fff, value, "CMD_ARG");
      strobe_write(RegCmdArg, 32'hffff_ffa3, 4'b0001, 32'h0001_3fff, value, "CMD_ARG");
      strobe_write(RegCmdArg, 32'hffff_d7ff, 4'b0010, 32'h0001_3fff, value, "CMD_ARG");
      strobe_write(RegCmdArg, 32'h0000_0000, 4'b0100, 32'h0001_3fff, value, "CMD_ARG");
      strobe_write(RegCmdArg, 32'hffff_ffff, 4'b1000, 32'h0001_3fff, value, "CMD_ARG");
      strobe_write(RegCmdArg, 32'h0001_0000, 4'b1011, 32'h0001_3fff, value, "CMD_ARG");
      value = 32'h0;
      strobe_write(RegIrqEnable, 32'h0000_0003, 4'b1110, 32'h3, value, "IRQ_ENABLE");
      strobe_write(RegIrqEnable, 32'hffff_ff03, 4'b0001, 32'h3, value, "IRQ_ENABLE");
      strobe_write(RegIrqEnable, 32'h0000_0000, 4'b1110, 32'h3, value, "IRQ_ENABLE");
      strobe_write(RegIrqEnable, 32'h0000_0000, 4'b0001, 32'h3, value, "IRQ_ENABLE");
      value = 32'h8;
      apb.expect_read(RegMdcap, value, 32'hffff_ffff, "MDCAP at its reset value");
      strobe_write(RegMdcap, 32'h0000_0003, 4'b1110, 32'hf, value, "MDCAP");
      strobe_write(RegMdcap, 32'hffff_fff3, 4'b0001, 32'hf, value, "MDCAP");
      strobe_write(RegMdcap, 32'h0000_0008, 4'b1111, 32'hf, value, "MDCAP");
      value = 32'h0;
      strobe_write(RegCmdAddrLo, 32'hffff_ffff, 4'b1111, 32'hffff_ffff, value, "CMD_ADDR_LO");
      strobe_write(RegCmdAddrLo, 32'h0000_0000, 4'b0101, 32'hffff_ffff, value, "CMD_ADDR_LO");

      // a command takes CMD_ADDR as left by a byte write
      line = table_base + 48'h8;
      apb.write(RegCmdAddrLo, line[31:0]);
      apb.write(RegCmdAddrHi, 32'(line[47:32]));
      line = table_base + 48'h10;
      apb.write(RegCmdAddrLo, {24'hff_ffff, line[7:0]}, 4'b0001);
      apb.write(RegCmdPush, 32'(CmdTableRead));
      poll(RegCmdStatus, 32'h200, 32'h200, 2000, "table read after a byte write");
      apb.expect_read(RegCmdResult, 32'(CodeOk) << 8 | 32'(CmdTableRead), 32'hf0f,
                      "CMD_RESULT of the table read");
      apb.read(RegCmdRdataLo, value);
      rdata[31:0] = value;
      apb.read(RegCmdRdataHi, value);
      rdata[63:32] = value;
      if (rdata != model.table_read(line)) begin
        report.fail($sformatf("strobe: table read returned %016h, expected %016h at %0h", rdata,
                              model.table_read(line), line));
      end

      // action bits in unstrobed lanes do nothing
      apb.write(RegCmdPop, 32'h1, 4'b1110);
      apb.expect_read(RegCmdStatus, 32'h201, 32'h30f, "CMD_STATUS after an unstrobed pop");
      apb.write(RegCmdPop, 32'h1, 4'b0001);
      apb.expect_read(RegCmdStatus, 32'h0, 32'h30f, "CMD_STATUS after the pop");
      apb.write(RegIkeyCtrl, 32'h8000_0000, 4'b0111);
      cycles(4);
      apb.expect_read(RegKeyStatus, 32'h100, 32'h700, "KEY_STATUS after an unstrobed Ki load");
      stage_key(k1, k2);
      apb.write(RegKeyCtrl, {1'b1, 22'h0, 1'b0, 2'b00, 6'd6}, 4'b0111);
      cycles(4);
      expect_key_slots(32'h0000_07be, aes256_build ? 32'h0000_0204 : 32'h0,
                       "after an unstrobed key load");

      // LOAD in byte 3 and KEY_ID in byte 0; the unstrobed SIZE is taken as 0
      stage_key(k1, k2);
      apb.write(RegKeyCtrl, 32'h8055_0106, 4'b1001);
      poll(RegKeyStatus, 32'h1, 32'h0, 200, "key load under strobe 1001");
      model.load_key(6, 1'b0, k1, k2);
      expect_key_slots(32'h0000_07fe, aes256_build ? 32'h0000_0204 : 32'h0,
                       "after a load under strobe 1001");

      // with byte 0 unstrobed the load goes to key ID 0
      stage_key(k1, k2);
      apb.write(RegKeyCtrl, 32'h8000_000b, 4'b1000);
      poll(RegKeyStatus, 32'h1, 32'h0, 200, "key load under strobe 1000");
      model.load_key(0, 1'b0, k1, k2);
      expect_key_slots(32'h0000_07ff, aes256_build ? 32'h0000_0204 : 32'h0,
                       "after a load under strobe 1000");

      // traffic under the key loaded by the byte write
      for (int n = 0; n < 4; n++) access_line(1'b1, page_addr(PageNoKey) + addr_t'(n) * 64);
      for (int n = 0; n < 4; n++) access_line(1'b0, page_addr(PageNoKey) + addr_t'(n) * 64);
      check_log("strobed key loads");
      check_image("strobed key loads");
      apb.expect_read(RegKeyStatus, 32'h100, 32'h703, "KEY_STATUS after traffic");

      // a fail-fast key ID with an earlier logged event of another type
      apb.write(RegFailfastCount, 32'h0);
      model.failfast_count = 0;
      set_policy(12, 1'b0, 1'b0, 1'b0, 4'b0010);
      set_page_entry(PageUnset, 1, 12);
      invalidate_pages();
      command(CmdInvalidatePolicies, '0, '0, '0, 12, 1'b0, CodeOk, rdata);
      access_line(1'b0, page_addr(PageUnset));
      access_line(1'b1, page_addr(PageUnset) + 12'h040);
      check_log("policy 12 disabled");
      set_policy(12, 1'b1, 1'b0, 1'b0, 4'b0010);
      command(CmdInvalidatePolicies, '0, '0, '0, 12, 1'b0, CodeOk, rdata);
      access_line(1'b0, page_addr(PageUnset) + 12'h080);
      access_line(1'b1, page_addr(PageUnset) + 12'h0c0);
      access_line(1'b0, page_addr(PageUnset) + 12'h100);
      apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
      if (model.failfast_count != 3) begin
        report.fail($sformatf("fail fast: the model counted %0d fail-fast operations, expected 3",
                              model.failfast_count));
      end
      check_log("key 12 never loaded");

      // the same key ID once loaded, then retired
      stage_key(k1, k2);
      apb.write(RegKeyCtrl, {1'b1, 22'h0, 1'b0, 2'b00, 6'd12});
      poll(RegKeyStatus, 32'h1, 32'h0, 200, "key load 12");
      model.load_key(12, 1'b0, k1, k2);
      access_line(1'b1, page_addr(PageUnset) + 12'h140);
      set_policy(12, 1'b1, 1'b0, 1'b0, 4'b0001);
      command(CmdInvalidatePolicies, '0, '0, '0, 12, 1'b0, CodeOk, rdata);
      access_line(1'b0, page_addr(PageUnset) + 12'h140);
      set_policy(12, 1'b1, 1'b0, 1'b0, 4'b0010);
      command(CmdInvalidatePolicies, '0, '0, '0, 12, 1'b0, CodeOk, rdata);
      start_retire(12);
      command(CmdKeyRetire, '0, '0, '0, 12, 1'b0, CodeOk, rdata);
      model.retire_key(12);
      model.retiring[12] = 1'b0;
      access_line(1'b0, page_addr(PageUnset) + 12'h140);
      access_line(1'b0, page_addr(PageUnset) + 12'h180);
      check_log("key 12 retired");

      // a refused Ki load sets IKEY_ERROR and leaves H as it was
      data = $urandom();
      for (int w = 0; w < 4; w++) apb.write(RegIkey + 4 * w, data + w);
      apb.write(RegIkeyCtrl, 32'h8000_0000);
      cycles(4);
      ikey_refused = 1'b1;
      apb.expect_read(RegKeyStatus, 32'h500, 32'h700, "KEY_STATUS after a refused Ki load");
      line = page_addr(PageWriteOnce + 1) + 12'hfc0;
      access_line(1'b1, line);
      access_line(1'b0, line);
      load_key(13, 1'b0);
      apb.expect_read(RegKeyStatus, 32'h500, 32'h700, "KEY_STATUS after a later key load");
      check_log("refused Ki load");
      check_image("register rules");
    endtask

    // entries logged while requests raced the retirement
    task drain_log_type(int err_type, int key_id);
      bit [31:0] count;
      bit [31:0] info;
      apb.read(RegErrStatus, count);
      for (int n = 0; n < int'(count[4:0]); n++) begin
        apb.read(RegErrInfo, info);
        if (info[3:0] != err_type || info[13:8] != key_id) begin
          report.fail($sformatf("retire: log entry type %0d key %0d while key %0d retired",
                                info[3:0], info[13:8], key_id));
        end
        apb.write(RegErrPop, 32'h1);
      end
      model.log_emptied();
    endtask

    // KEY_RETIRE with the cycles of the last poll that found it running and
    // of the first that found it done
    task retire_timed(int key_id, output longint running, output longint done);
      bit [31:0] value;
      int tries;
      apb.write(RegCmdAddrLo, 32'h0);
      apb.write(RegCmdAddrHi, 32'h0);
      apb.write(RegCmdDataLo, 32'h0);
      apb.write(RegCmdDataHi, 32'h0);
      apb.write(RegCmdArg, {15'h0, 1'b0, 2'b00, 6'(key_id), 8'h00});
      apb.write(RegCmdPush, 32'(CmdKeyRetire));
      running = ctl.cycle;
      tries = 0;
      forever begin
        apb.read(RegCmdStatus, value);
        if (value[9]) break;
        running = ctl.cycle;
        tries++;
        if (tries >= 2000) begin
          report.fail($sformatf("KEY_RETIRE of key %0d: not done after %0d polls", key_id, tries));
          break;
        end
      end
      done = ctl.cycle;
      apb.read(RegCmdResult, value);
      if (value[3:0] != CmdKeyRetire || value[11:8] != CodeOk) begin
        report.fail($sformatf("KEY_RETIRE of key %0d: result opcode %0d code %0d", key_id,
                              value[3:0], value[11:8]));
      end
      apb.write(RegCmdPop, 32'h1);
    endtask

    function bit under_key(addr_t addr, int key_id);
      int mode;
      key_id_t page_key;
      model.page_entry(addr, mode, page_key);
      return page_key == key_id;
    endfunction

    // a sent request under the key that got an error response, on the line
    // of addr unless any_line is set
    function bit failed_under(ang_axi_txn txn, int key_id, addr_t addr, bit any_line);
      line_idx_t line;
      line = line_idx_t'(addr >> 6);
      if (txn.region != RegionProtected || txn.decerr || txn.done_time < 0) return 1'b0;
      if (txn.write) begin
        if (txn.bresp != RespSlvErr) return 1'b0;
        foreach (txn.ops[i]) begin
          if (under_key(addr_t'(txn.ops[i].line) << 6, key_id) &&
              (any_line || txn.ops[i].line == line)) return 1'b1;
        end
      end else begin
        foreach (txn.rresp[beat]) begin
          if (txn.rresp[beat] == RespSlvErr &&
              under_key(addr_t'(txn.ops[txn.beat_op[beat]].line) << 6, key_id) &&
              (any_line || txn.ops[txn.beat_op[beat]].line == line)) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Log of a retirement that raced traffic, matched to the requests in
    // sent. The first fail fast before completion is logged, and so is the
    // first after it, which can come from a request accepted before
    // completion and checked after it. Completion lies between the polls at
    // running and done, so a response two cycles before running was judged
    // before it.
    task drain_retire_log(int key_id, longint running, longint done);
      bit [31:0] count;
      bit [31:0] info;
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      addr_t addrs[$];
      bit failed_before;
      bit logged_after;
      bit only_after;
      bit found;
      ang_axi_txn first_fail;
      ang_axi_txn match;

      apb.read(RegErrStatus, count);
      for (int n = 0; n < int'(count[4:0]); n++) begin
        apb.read(RegErrInfo, info);
        apb.read(RegErrAddrLo, addr_lo);
        apb.read(RegErrAddrHi, addr_hi);
        if (info[3:0] != ErrKeyInvalid || info[13:8] != key_id) begin
          report.fail($sformatf("retire: log entry type %0d key %0d while key %0d retired",
                                info[3:0], info[13:8], key_id));
        end
        addrs.push_back({addr_hi[15:0], addr_lo});
        apb.write(RegErrPop, 32'h1);
      end

      failed_before = 1'b0;
      foreach (sent[i]) begin
        if (sent[i].done_time < running - 2 && failed_under(sent[i], key_id, '0, 1'b1)) begin
          failed_before = 1'b1;
          first_fail = sent[i];
          break;
        end
      end

      // a lone entry belongs after completion only if no response showed a
      // fail fast before it and every request failed on its line came later
      logged_after = addrs.size() == 2;
      if (addrs.size() == 1 && !failed_before) begin
        only_after = 1'b1;
        found = 1'b0;
        foreach (sent[i]) begin
          if (failed_under(sent[i], key_id, addrs[0], 1'b0)) begin
            found = 1'b1;
            if (sent[i].accept_time <= done + 1) only_after = 1'b0;
          end
        end
        if (!found || !only_after) begin
          report.fail($sformatf("retire: one entry at %0h, and the ports cannot tell whether it was logged before or after KEY_RETIRE completed (polls at %0d and %0d)",
                                addrs[0], running, done));
        end
        logged_after = 1'b1;
      end
      if (addrs.size() > 2) begin
        report.fail($sformatf("retire: %0d entries for key %0d, expected the first fail fast before KEY_RETIRE completed and the first after",
                              addrs.size(), key_id));
      end
      if (failed_before && addrs.size() == 0) begin
        report.fail($sformatf("retire: %s answered at %0d failed fast before KEY_RETIRE completed, and nothing was logged",
                              first_fail.describe(), first_fail.done_time));
      end

      // the entry after completion comes from a request answered after it
      match = null;
      if (logged_after && addrs.size() > 0) begin
        foreach (sent[i]) begin
          if (failed_under(sent[i], key_id, addrs[$], 1'b0) && sent[i].done_time >= running - 2 &&
              (match == null || sent[i].accept_time < match.accept_time)) begin
            match = sent[i];
          end
        end
        if (match == null) begin
          report.fail($sformatf("retire: last entry at %0h matches no request under key %0d that failed fast after KEY_RETIRE completed",
                                addrs[$], key_id));
        end
      end
      if (addrs.size() > 0 && (failed_before || addrs.size() == 2)) begin
        found = 1'b0;
        foreach (sent[i]) begin
          if (failed_under(sent[i], key_id, addrs[0], 1'b0) && sent[i].accept_time <= done + 1)
          begin
            found = 1'b1;
          end
        end
        if (!found) begin
          report.fail($sformatf("retire: first entry at %0h matches no request under key %0d that failed fast before KEY_RETIRE completed",
                                addrs[0], key_id));
        end
      end

      // requests accepted after completion failed fast in the model too
      if (model.failfast_logged[key_id] && !logged_after) begin
        report.fail($sformatf("retire: a request under key %0d accepted after KEY_RETIRE completed failed fast, and the log holds no entry after completion",
                              key_id));
      end
      $display("key retire: %0d entries, %0s before completion, %0s after it (polls at %0d and %0d, %0s accepted after completion), %0s",
               addrs.size(), failed_before || addrs.size() == 2 ? "one" : "none",
               logged_after ? "one" : "none", running, done,
               model.failfast_logged[key_id] ? "requests" : "no request",
               match == null ? "later accesses log the entry after completion"
                             : $sformatf("that entry from %s accepted %0s at %0d, answered at %0d",
                                         match.describe(),
                                         match.accept_time <= done ? "before completion"
                                                                   : "after completion",
                                         match.accept_time, match.done_time));
      model.log_emptied();
      model.failfast_logged[key_id] = logged_after;
    endtask

    // write-once pages 24 to 31 (key 3, initialized), 21 (key 3, never
    // initialized) and 18 (XTS, key 1)
    task add_write_once_pages();
      table_write(table_base + addr_t'(PageWoFresh), {8{2'd3, 6'd3}}, 8'hff);
      set_page_entry(PageWoUninit, 3, 3);
      set_page_entry(PageTableReplay, 1, 1);
      invalidate_pages();
      for (int page = PageWoFresh; page < PageWoFresh + 8; page++) begin
        page_init(page_addr(page), page == PageWoFresh);
      end
    endtask

    function ang_axi_txn full_write(int initiator, addr_t addr, int lines);
      ang_axi_txn txn;
      txn = make_txn(initiator, 1'b1, addr, lines - 1, 6, BurstIncr);
      foreach (txn.wstrb[beat]) txn.wstrb[beat] = '1;
      return txn;
    endfunction

    // strobes on every active lane, so no line operation is empty
    function ang_axi_txn lane_write(int initiator, addr_t addr, int len, int size, int burst);
      ang_axi_txn txn;
      txn = make_txn(initiator, 1'b1, addr, len, size, burst);
      foreach (txn.wstrb[beat]) begin
        txn.wstrb[beat] = beat_lanes(beat_address(addr, len, size, burst, beat), size);
      end
      return txn;
    endfunction

    task expect_line(ang_axi_txn txn, line_t expected, string what);
      if (txn.rresp[0] != RespOkay || txn.ruser[0] || txn.rdata[0] != expected) begin
        report.fail($sformatf("%s: read of %0h returned resp %0d poison %0d data %0h, expected OKAY with %0h",
                              what, txn.addr, txn.rresp[0], txn.ruser[0], txn.rdata[0],
                              expected));
      end
    endtask

    task expect_unchanged(addr_t addr, line_t data, line_t mac, string what);
      if (attacker.snapshot(addr) != data) begin
        report.fail($sformatf("%s: line %0h changed in memory", what, addr));
      end
      if (attacker.snapshot(model.mac_line_addr(addr)) != mac) begin
        report.fail($sformatf("%s: MAC line of %0h changed in memory", what, addr));
      end
    endtask

    task expect_retry_count(string what);
      apb.expect_read(RegRetryCount, 32'(model.retry_count), 32'hffff,
                      {what, ": RETRY_COUNT"});
    endtask

    // RETRY_COUNT when the corrupted response may have gone to a dropped read
    task accept_retry_count(int lowest, string what);
      bit [31:0] value;
      apb.read(RegRetryCount, value);
      if (int'(value[15:0]) < lowest || int'(value[15:0]) > model.retry_count) begin
        report.fail($sformatf("%s: RETRY_COUNT %0d, expected %0d to %0d", what, value[15:0],
                              lowest, model.retry_count));
      end
      model.retry_count = int'(value[15:0]);
    endtask

    task test_write_once();
      addr_t page;
      ang_axi_txn txn;
      bring_up();
      add_write_once_pages();
      check_log("set-up");
      page = page_addr(PageWoFresh);

      // unwritten lines read as initialized
      send_and_wait(make_txn(0, 1'b0, page, 7, 6, BurstIncr));
      access_line(1'b0, page + 12'h9c0);

      // full, partial and narrow writes, each followed by a second write
      access_line(1'b1, page);
      access_line(1'b1, page, 1);
      access_line(1'b0, page, 2);
      txn = make_txn(1, 1'b1, page + 12'h040, 0, 6, BurstIncr);
      txn.wstrb[0] = 64'h0000_ffff_0000_ff0f;
      send_and_wait(txn);
      txn = make_txn(2, 1'b1, page + 12'h040, 0, 6, BurstIncr);
      txn.wstrb[0] = 64'hffff_0000_ffff_00f0;
      send_and_wait(txn);
      access_line(1'b0, page + 12'h040);
      send_and_wait(lane_write(2, page + 12'h090, 3, 2, BurstIncr));
      send_and_wait(lane_write(3, page + 12'h0a3, 0, 0, BurstIncr));
      send_and_wait(lane_write(3, page + 12'h008, 1, 3, BurstIncr));
      send_and_wait(make_txn(0, 1'b0, page + 12'h080, 15, 2, BurstIncr));
      send_and_wait(make_txn(0, 1'b0, page + 12'h000, 3, 3, BurstFixed));
      check_log("single lines");

      // bursts over written and unwritten lines
      access_line(1'b1, page + 12'h100);
      access_line(1'b1, page + 12'h180);
      send_and_wait(full_write(1, page + 12'h0c0, 6));
      send_and_wait(make_txn(2, 1'b0, page + 12'h0c0, 5, 6, BurstIncr));
      access_line(1'b1, page + 12'h280);
      send_and_wait(lane_write(3, page + 12'h260, 3, 5, BurstIncr));
      send_and_wait(make_txn(0, 1'b0, page + 12'h240, 2, 6, BurstIncr));
      send_and_wait(lane_write(1, page + 12'h330, 7, 4, BurstWrap));
      send_and_wait(make_txn(2, 1'b0, page + 12'h300, 1, 6, BurstIncr));
      send_and_wait(lane_write(2, page + 12'h3c0, 3, 4, BurstFixed));
      send_and_wait(lane_write(2, page + 12'h3c0, 3, 4, BurstFixed));
      access_line(1'b0, page + 12'h3c0);
      check_log("bursts");

      // a page that was never initialized
      model.resync_line(line_idx_t'((page_addr(PageWoUninit) + 12'h100) >> 6));
      access_line(1'b0, page_addr(PageWoUninit) + 12'h100);
      check_log("uninitialized page");

      // initialized again, every line takes one more write
      page_init(page, 1'b0);
      send_and_wait(make_txn(0, 1'b0, page, 63, 6, BurstIncr));
      access_line(1'b1, page);
      access_line(1'b1, page, 1);
      send_and_wait(lane_write(1, page + 12'h090, 3, 2, BurstIncr));
      send_and_wait(full_write(2, page + 12'h0c0, 6));
      send_and_wait(full_write(3, page + 12'h0c0, 2));
      send_and_wait(make_txn(0, 1'b0, page, 15, 6, BurstIncr));
      check_log("after initialization");
      check_image("write-once");
    endtask

    // review row 5 in the minimal build's form
    task test_write_once_retry();
      addr_t page;
      addr_t line;
      addr_t mac_line;
      ang_axi_txn reader;
      ang_axi_txn writer;
      line_t expected;
      int lowest;
      bring_up();
      add_write_once_pages();
      page = page_addr(PageWoFresh + 1);
      for (int k = 0; k < 4; k++) access_line(1'b1, page + addr_t'(k) * 64);
      check_log("set-up");
      apb.write(RegRetryCount, 32'h0);
      model.retry_count = 0;

      // one corrupted response of the data line, of an unwritten line, and of
      // the MAC line
      model.read_corrupt_budget[line_idx_t'(page >> 6)] = 1;
      access_line(1'b0, page);
      expect_retry_count("corrupted data line");
      model.read_corrupt_budget[line_idx_t'((page + 12'h300) >> 6)] = 1;
      access_line(1'b0, page + 12'h300);
      // the default build caches MAC lines, so only the minimal build fetches
      // one for this read
      if (!tree_build) begin
        mac_line = model.mac_line_addr(page + 12'h040);
        model.read_corrupt_budget[line_idx_t'(mac_line >> 6)] = 1;
        model.read_corrupt_bit[line_idx_t'(mac_line >> 6)] =
            MacWidth * model.mac_slot(page + 12'h040) + 5;
        access_line(1'b0, page + 12'h040);
        expect_retry_count("corrupted MAC line");
      end
      check_log("single corruptions");

      // corrupted twice, the error stands and memory is still good
      model.read_corrupt_budget[line_idx_t'((page + 12'h080) >> 6)] = 2;
      access_line(1'b0, page + 12'h080);
      access_line(1'b0, page + 12'h080);
      expect_retry_count("corrupted twice");
      apb.expect_read(RegContainedLo, 32'h0, 32'hffff_ffff, "CONTAINED_LO under continue");
      check_log("double corruption");

      // a write from another initiator while the read is retried
      line = page + 12'h0c0;
      expected = model.latest(line_idx_t'(line >> 6)).data;
      for (int round = 0; round < 2; round++) begin
        model.read_corrupt_budget[line_idx_t'(line >> 6)] = 1;
        reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
        port.push(reader);
        while (reader.accept_time < 0) @(posedge ctl.clk);
        cycles(2);
        writer = make_txn(1, 1'b1, line, 0, 6, BurstIncr);
        writer.wstrb[0] = round == 0 ? '1 : 64'h0f0f_0000_ffff_0ff0;
        port.push(writer);
        while (reader.done_time < 0 || writer.done_time < 0) @(posedge ctl.clk);
        expect_line(reader, expected, $sformatf("read with a concurrent write, round %0d", round));
        if (writer.bresp != RespSlvErr) begin
          report.fail($sformatf("second write to write-once line %0h during a retry got bresp %0d",
                                line, writer.bresp));
        end
        expect_retry_count($sformatf("retry with a concurrent write, round %0d", round));
      end
      check_log("concurrent write");

      // The read follows the write here, so its first fetch may be dropped and
      // issued again, and the corrupted response is then never checked.
      lowest = model.retry_count;
      model.read_corrupt_budget[line_idx_t'(line >> 6)] = 1;
      writer = full_write(1, line, 1);
      port.push(writer);
      while (writer.accept_time < 0) @(posedge ctl.clk);
      reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
      port.push(reader);
      while (reader.done_time < 0 || writer.done_time < 0) @(posedge ctl.clk);
      expect_line(reader, expected, "read behind a refused write");
      accept_retry_count(lowest, "read behind a refused write");
      model.read_corrupt_budget.delete();

      // an unwritten line, whose read may be placed on either side of the write
      line = page + 12'h380;
      lowest = model.retry_count;
      model.read_corrupt_budget[line_idx_t'(line >> 6)] = 1;
      reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
      port.push(reader);
      while (reader.accept_time < 0) @(posedge ctl.clk);
      cycles(2);
      writer = full_write(1, line, 1);
      port.push(writer);
      while (reader.done_time < 0 || writer.done_time < 0) @(posedge ctl.clk);
      accept_retry_count(lowest, "first write during a retry");
      model.read_corrupt_budget.delete();
      access_line(1'b0, line);
      check_log("first write during a retry");
      check_image("write-once retry");
    endtask

    // review row 6
    task test_tamper_write();
      addr_t page;
      addr_t line;
      addr_t table_line;
      line_t tampered;
      line_t mac;
      ang_axi_txn txn;
      bit [63:0] rdata;
      bring_up();
      add_write_once_pages();
      page = page_addr(PageWoFresh + 2);
      check_log("set-up");

      // unwritten line: the read of the partial write fails, the write is dropped
      line = page + 12'h100;
      attacker.flip_bit(line, 100);
      tampered = attacker.snapshot(line);
      mac = attacker.snapshot(model.mac_line_addr(line));
      txn = make_txn(1, 1'b1, line, 0, 6, BurstIncr);
      txn.wstrb[0] = 64'h0000_0000_ffff_ffff;
      send_and_wait(txn);
      send_and_wait(lane_write(2, line + 12'h020, 3, 2, BurstIncr));
      expect_unchanged(line, tampered, mac, "partial write over a tampered unwritten line");
      access_line(1'b0, line);
      check_log("tampered unwritten line");

      // written line: the write is refused before any check
      line = page + 12'h200;
      access_line(1'b1, line);
      attacker.flip_bit(line, 300);
      tampered = attacker.snapshot(line);
      mac = attacker.snapshot(model.mac_line_addr(line));
      txn = make_txn(1, 1'b1, line, 0, 6, BurstIncr);
      txn.wstrb[0] = 64'hffff_0000_0000_0000;
      send_and_wait(txn);
      access_line(1'b1, line, 2);
      expect_unchanged(line, tampered, mac, "write over a tampered written line");
      access_line(1'b0, line);
      check_log("tampered written line");
      apb.expect_read(RegContainedLo, 32'h0, 32'hffff_ffff, "CONTAINED_LO under continue");

      // a full-line write reads nothing, so it replaces the tampered line
      access_line(1'b1, page + 12'h100, 3);
      access_line(1'b0, page + 12'h100);
      check_log("full write over a tampered line");

      // page-table line
      table_line = table_base + 12'h040;
      attacker.flip_bit(table_line, 77);
      tampered = attacker.snapshot(table_line);
      mac = attacker.snapshot(model.mac_line_addr(table_line));
      command(CmdTableWrite, table_line + 12'h008, 64'h0123_4567_89ab_cdef, 8'hff, 0, 1'b0,
              CodeIntegrity, rdata);
      model.expect_log(ErrTableWalk, 1'b1, 1'b0, 0, table_line);
      expect_unchanged(table_line, tampered, mac, "TABLE_WRITE over a tampered table line");
      command(CmdTableRead, table_line + 12'h008, '0, '0, 0, 1'b0, CodeIntegrity, rdata);
      model.expect_log(ErrTableWalk, 1'b0, 1'b0, 0, table_line);
      invalidate_pages();
      access_line(1'b0, prot_base + addr_t'(64) * 4096 + 12'h040);
      check_log("tampered page-table line");

      // policy line of key IDs 56 to 63, none in use
      table_line = table_base + (addr_t'(1) << (prot_log2 - 12)) + 12'h1c0;
      attacker.flip_bit(table_line, 9);
      tampered = attacker.snapshot(table_line);
      mac = attacker.snapshot(model.mac_line_addr(table_line));
      command(CmdTableWrite, table_line + 12'h020, 64'h0000_0000_0000_0201, 8'h03, 0, 1'b0,
              CodeIntegrity, rdata);
      model.expect_log(ErrTableWalk, 1'b1, 1'b0, 0, table_line);
      expect_unchanged(table_line, tampered, mac, "TABLE_WRITE over a tampered policy line");
      check_log("tampered policy line");
      check_image("tamper write");
    endtask

    // review row 7, minimal build
    task test_replay();
      addr_t page;
      addr_t other;
      addr_t line;
      addr_t table_line;
      line_t old_data;
      line_t old_mac;
      line_t old_value;
      line_t written_value;
      line_t set_data;
      line_t set_mac;
      ang_axi_txn reader;
      bring_up();
      add_write_once_pages();
      check_log("set-up");

      // a write-once line and its MAC line back to initialization
      page = page_addr(PageWoFresh + 3);
      line = page + 12'h140;
      old_data = attacker.snapshot(line);
      old_mac = attacker.snapshot(model.mac_line_addr(line));
      access_line(1'b1, line);
      attacker.restore(line, old_data);
      attacker.restore(model.mac_line_addr(line), old_mac);
      attacker.resync_group(line);
      reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
      send_and_wait(reader);
      if (!tree_build) expect_line(reader, '0, "replayed initialization");
      access_line(1'b1, line, 1);
      access_line(1'b0, line);
      check_log("write-once replay");

      // an older written value, replayed across a later initialization
      line = page + 12'h400;
      access_line(1'b1, line);
      old_value = model.latest(line_idx_t'(line >> 6)).data;
      old_data = attacker.snapshot(line);
      old_mac = attacker.snapshot(model.mac_line_addr(line));
      page_init(page, 1'b0);
      access_line(1'b1, line, 2);
      attacker.restore(line, old_data);
      attacker.restore(model.mac_line_addr(line), old_mac);
      attacker.resync_group(line);
      reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
      send_and_wait(reader);
      if (!tree_build) expect_line(reader, old_value, "replayed older value");
      access_line(1'b1, line, 3);
      check_log("older value replay");

      // a page-table line: the page goes back to its old key unnoticed
      table_line = model.page_entry_addr(page_addr(PageTableReplay)) & ~addr_t'(63);
      old_data = attacker.snapshot(table_line);
      old_mac = attacker.snapshot(model.mac_line_addr(table_line));
      line = page_addr(PageTableReplay) + 12'h080;
      set_mac = '0;
      access_line(1'b1, line);
      set_page_entry(PageTableReplay, 1, 10);
      invalidate_pages();
      access_line(1'b1, line, 1);
      written_value = model.latest(line_idx_t'(line >> 6)).data;
      set_data = attacker.snapshot(table_line);
      set_mac = attacker.snapshot(model.mac_line_addr(table_line));
      attacker.restore(table_line, old_data);
      attacker.restore(model.mac_line_addr(table_line), old_mac);
      attacker.resync_group(table_line);
      invalidate_pages();
      model.resync_line(line_idx_t'(line >> 6));
      reader = make_txn(2, 1'b0, line, 0, 6, BurstIncr);
      send_and_wait(reader);
      if (!tree_build) begin
        expect_line(reader, model.xts_decrypt(1, line_idx_t'(line >> 6),
                                              attacker.snapshot(line)), "replayed table line");
        if (reader.rdata[0] == written_value) begin
          report.fail("replayed table line: the read decrypted under the new key");
        end
      end
      check_log("table replay");

      // the default build catches the replay, so the table line goes back
      if (tree_build) begin
        attacker.restore(table_line, set_data);
        attacker.restore(model.mac_line_addr(table_line), set_mac);
        attacker.resync_group(table_line);
        invalidate_pages();
        model.resync_line(line_idx_t'(line >> 6));
      end

      // splicing and relocation are caught on the next read
      page = page_addr(PageWoFresh + 4);
      other = page_addr(PageWoFresh + 5);
      for (int k = 0; k < 10; k++) access_line(1'b1, page + addr_t'(k) * 64, k % 4);
      access_line(1'b1, other + 12'h140);
      attacker.swap_lines(page + 12'h040, page + 12'h080);
      access_line(1'b0, page + 12'h040);
      access_line(1'b0, page + 12'h080);
      attacker.swap_with_macs(page + 12'h0c0, page + 12'h100);
      access_line(1'b0, page + 12'h0c0);
      access_line(1'b0, page + 12'h100);
      attacker.swap_with_macs(page + 12'h140, other + 12'h140);
      access_line(1'b0, other + 12'h140);
      access_line(1'b0, page + 12'h140);
      attacker.relocate(page + 12'h180, page + 12'h1c0);
      access_line(1'b0, page + 12'h1c0);
      access_line(1'b0, page + 12'h180);
      attacker.relocate(page + 12'h200, page + 12'h3c0);
      access_line(1'b0, page + 12'h3c0);
      access_line(1'b0, page + 12'h200);
      check_log("splicing and relocation");
      apb.expect_read(RegContainedLo, 32'h0, 32'hffff_ffff, "CONTAINED_LO under continue");
      check_image("replay");
    endtask

    // traffic beside a page initialization
    task init_reads(int initiator, addr_t page);
      ang_axi_txn txn;
      int first;
      int len;
      while (!init_stop) begin
        first = $urandom_range(63, 0);
        len = $urandom_range(3, 0);
        if (first + len > 63) len = 63 - first;
        txn = make_txn(initiator, 1'b0, page + addr_t'(first) * 64, len, 6, BurstIncr);
        init_read_list.push_back(txn);
        send(txn);
        cycles($urandom_range(12, 0));
      end
      active_generators--;
    endtask

    task init_writes(int initiator, addr_t page, int lines[$]);
      foreach (lines[n]) begin
        cycles($urandom_range(60, 20));
        init_write_list[lines[n]] = full_write(initiator, page + addr_t'(lines[n]) * 64, 1);
        send(init_write_list[lines[n]]);
      end
      active_generators--;
    endtask

    task neighbour_traffic(int initiator, addr_t pages[$], bit write_once);
      int next_line[addr_t];
      addr_t page;
      foreach (pages[n]) next_line[pages[n]] = 40 + initiator;
      while (!init_stop) begin
        page = pages[$urandom_range(pages.size() - 1, 0)];
        if (!write_once) begin
          send(random_txn(initiator, chance(50), page, 1'b0));
        end else if (chance(40) && next_line[page] < 64) begin
          send(full_write(initiator, page + addr_t'(next_line[page]) * 64, 1));
          next_line[page] += 2;
        end else begin
          send(make_txn(initiator, 1'b0, page + addr_t'($urandom_range(63, 0)) * 64, 0, 6,
                        BurstIncr));
        end
        cycles($urandom_range(15, 0));
      end
      active_generators--;
    endtask

    task irq_rise_watch();
      while (apb_vif.irq !== 1'b1) @(posedge ctl.clk);
      init_rise = ctl.cycle;
    endtask

    task init_under_traffic(int target, addr_t neighbours[$], bit write_once, int lines[$]);
      addr_t page;
      line_idx_t line;
      line_t old_lines[64];
      line_t data;
      ang_axi_txn reader;
      ang_axi_txn txn;
      longint push_time;
      longint rise;
      bit [31:0] value;
      bit zero_ok;
      bit old_ok;
      bit new_ok;
      int seen_old;
      int seen_zero;
      int seen_new;
      int late_writes;
      string label;
      int init_opcode;
      // The default build keeps the sibling pages initialized with NEXT, as
      // software would after the group's first page.
      init_opcode = tree_build ? CmdPageInitNext : CmdPageInitFirst;
      label = write_once ? "write-once page" : "XTS page";
      page = page_addr(target);

      // known content before the command
      if (write_once) begin
        send_and_wait(full_write(0, page, 16));
        send_and_wait(full_write(1, page + 12'h400, 16));
      end else begin
        for (int quarter = 0; quarter < 4; quarter++) begin
          send_and_wait(full_write(quarter, page + addr_t'(quarter) * 1024, 16));
        end
      end
      foreach (neighbours[n]) begin
        send_and_wait(full_write(2, neighbours[n], 8));
      end
      for (int k = 0; k < 64; k++) begin
        line = line_idx_t'((page >> 6) + k);
        old_lines[k] = model.latest(line).data;
        model.data_unchecked[line] = 1'b1;
      end
      check_log({label, ": before initialization"});

      // traffic, then the command in the middle of it
      apb.write(RegIrqEnable, 32'h2);
      max_outstanding = 32;
      init_stop = 1'b0;
      init_read_list.delete();
      init_write_list.delete();
      active_generators = 4;
      fork
        init_reads(0, page);
        init_writes(1, page, lines);
        neighbour_traffic(2, neighbours, write_once);
        neighbour_traffic(3, neighbours, write_once);
      join_none
      cycles(150);
      init_rise = -1;
      fork
        irq_rise_watch();
      join_none
      apb.write(RegCmdAddrLo, page[31:0]);
      apb.write(RegCmdAddrHi, 32'(page[47:32]));
      apb.write(RegCmdArg, 32'h0);
      apb.write(RegCmdPush, 32'(init_opcode));
      push_time = ctl.cycle;
      $display("page init: %s, opcode %0d pushed at cycle %0d", label, init_opcode, push_time);
      while (init_rise < 0 && ctl.cycle - push_time < 20000) @(posedge ctl.clk);
      rise = init_rise;
      if (rise < 0) report.fail($sformatf("%s: PAGE_INIT did not complete", label));
      cycles(200);
      init_stop = 1'b1;
      apb.read(RegCmdResult, value);
      if (value[3:0] != init_opcode || value[11:8] != CodeOk) begin
        report.fail($sformatf("%s: PAGE_INIT result opcode %0d code %0d", label,
                              value[3:0], value[11:8]));
      end
      apb.write(RegCmdPop, 32'h1);
      apb.write(RegIrqEnable, 32'h0);
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
      $display("page init: %s, irq_o rose at cycle %0d", label, rise);

      // every line is cleared, or holds a write that took effect after the
      // clearing; the completion lies one or two cycles before irq_o rises
      reader = make_txn(0, 1'b0, page, 63, 6, BurstIncr);
      send_and_wait(reader);
      late_writes = 0;
      for (int k = 0; k < 64; k++) begin
        line = line_idx_t'((page >> 6) + k);
        data = reader.rdata[k];
        zero_ok = 1'b1;
        new_ok = 1'b0;
        // the new data is compared only where the write exists, because both
        // operands of || are evaluated in some simulators and a missing entry
        // is null
        if (init_write_list.exists(k)) begin
          if (init_write_list[k].accept_time >= rise) zero_ok = 1'b0;
          new_ok = (init_write_list[k].done_time >= push_time) &&
              (data == init_write_list[k].wdata[0]);
        end
        if (reader.rresp[k] != RespOkay || !((zero_ok && data == '0) || new_ok)) begin
          report.fail($sformatf("%s: line %0d after the command reads resp %0d data %0h",
                                label, k, reader.rresp[k], data));
        end
        if (data != '0) late_writes++;
        model.settle_line(line, data, write_once && data != '0);
        model.data_unchecked.delete(line);
      end

      // reads during the command saw each line whole, old or cleared
      seen_old = 0;
      seen_zero = 0;
      seen_new = 0;
      foreach (init_read_list[n]) begin
        txn = init_read_list[n];
        if (txn.done_time < 0) continue;
        for (int beat = 0; beat < txn.beats(); beat++) begin
          int k;
          k = int'(((txn.addr + addr_t'(beat) * 64) >> 6) & 63);
          data = txn.rdata[beat];
          old_ok = txn.accept_time <= rise - 1 && data == old_lines[k];
          zero_ok = data == '0 && (old_lines[k] == '0 || txn.done_time >= rise - 2);
          new_ok = 1'b0;
          if (init_write_list.exists(k)) begin
            if (init_write_list[k].done_time < txn.accept_time &&
                init_write_list[k].done_time >= 0) old_ok = 1'b0;
            new_ok = init_write_list[k].accept_time <= txn.done_time &&
                     data == init_write_list[k].wdata[0];
          end
          if (txn.rresp[beat] != RespOkay || !(old_ok || zero_ok || new_ok)) begin
            report.fail($sformatf("%s: read of line %0d accepted at %0d, done at %0d, resp %0d data %0h is neither old, cleared after completion nor written",
                                  label, k, txn.accept_time, txn.done_time, txn.rresp[beat],
                                  data));
            break;
          end
          if (old_ok) seen_old++;
          else if (zero_ok) seen_zero++;
          else seen_new++;
        end
      end
      $display("page init: %s, %0d beats old, %0d cleared, %0d newly written; %0d lines written after the clearing",
               label, seen_old, seen_zero, seen_new, late_writes);

      // model checks from here on
      send_and_wait(make_txn(1, 1'b0, page, 63, 6, BurstIncr));
      foreach (neighbours[n]) send_and_wait(make_txn(2, 1'b0, neighbours[n], 63, 6, BurstIncr));
      if (write_once) begin
        foreach (lines[n]) access_line(1'b1, page + addr_t'(lines[n]) * 64, 3);
        access_line(1'b1, page + 12'h000, 3);
      end
      check_log({label, ": after initialization"});
      check_image(label);
    endtask

    task test_page_init_traffic(bit write_once);
      addr_t neighbours[$];
      int lines[$];
      bring_up();
      add_write_once_pages();
      ddr.set_stress();
      ddr.latency = 40;
      ddr.jitter = 30;
      port.set_stress();
      if (!write_once) begin
        neighbours = '{page_addr(PageXts128), page_addr(PageXts128 + 2)};
        lines = '{3, 9, 17, 22, 30, 36, 41, 47, 55, 60};
        init_under_traffic(PageXts128 + 1, neighbours, 1'b0, lines);
      end else begin
        neighbours = '{page_addr(PageWoFresh + 6), page_addr(PageWoFresh)};
        lines = '{33, 37, 42, 45, 50, 53, 58, 61};
        init_under_traffic(PageWoFresh + 7, neighbours, 1'b1, lines);
      end
    endtask

    // A write to the page has its AW accepted before the push, while its W
    // beats wait behind a burst to the neighbouring page.
    task test_page_init_w_order();
      addr_t page;
      addr_t line;
      ang_axi_txn ahead;
      ang_axi_txn behind;
      ang_axi_txn reader;
      bit [31:0] value;
      bring_up();
      page = page_addr(PageXts128 + 1);
      line = page + 12'h440;
      for (int round = 0; round < 3; round++) begin
        port.w_gap_percent = 80;
        model.data_unchecked[line_idx_t'(line >> 6)] = 1'b1;
        ahead = full_write(2, page_addr(PageXts128) + addr_t'(round) * 1024, 16);
        behind = full_write(1, line, 1);
        port.push(ahead);
        port.push(behind);
        while (behind.accept_time < 0) @(posedge ctl.clk);
        cycles(round * 10);
        apb.write(RegCmdAddrLo, page[31:0]);
        apb.write(RegCmdAddrHi, 32'(page[47:32]));
        apb.write(RegCmdArg, 32'h0);
        apb.write(RegCmdPush, 32'(tree_build ? CmdPageInitNext : CmdPageInitFirst));
        $display("page init: W order round %0d, pushed at cycle %0d with %0d of %0d W beats of the burst ahead taken",
                 round, ctl.cycle, ahead.beats_done, ahead.beats());
        poll(RegCmdStatus, 32'h200, 32'h200, 3000,
             $sformatf("PAGE_INIT_FIRST, W order round %0d", round));
        apb.read(RegCmdResult, value);
        if (value[11:8] != CodeOk) begin
          report.fail($sformatf("W order round %0d: result code %0d", round, value[11:8]));
        end
        apb.write(RegCmdPop, 32'h1);
        port.w_gap_percent = 0;
        wait_idle();
        model.page_init(page);
        reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
        send_and_wait(reader);
        if (reader.rresp[0] != RespOkay ||
            !(reader.rdata[0] == '0 || reader.rdata[0] == behind.wdata[0])) begin
          report.fail($sformatf("W order round %0d: line %0h reads resp %0d data %0h, neither cleared nor written",
                                round, line, reader.rresp[0], reader.rdata[0]));
        end
        model.settle_line(line_idx_t'(line >> 6), reader.rdata[0], 1'b0);
        model.data_unchecked.delete();
      end
      check_log("W order");
      check_image("W order");
    endtask

    // key 10 retired while keys 10 and 1 both have traffic, then loaded again
    task test_key_retire_reload();
      addr_t retired_pages[$];
      addr_t other_pages[$];
      longint running;
      longint done;
      bring_up();
      ddr.set_stress();
      port.set_stress();
      for (int n = 0; n < 8; n++) access_line(1'b1, page_addr(PageRetire) + addr_t'(n) * 64);

      // a load into a valid slot is refused and changes nothing
      for (int w = 0; w < 8; w++) apb.write(RegKeyK1 + 4 * w, $urandom());
      apb.write(RegKeyCtrl, {1'b1, 22'h0, 1'b0, 2'b00, 6'd10});
      poll(RegKeyStatus, 32'h1, 32'h0, 200, "refused key load");
      apb.expect_read(RegKeyStatus, 32'h2, 32'h2,
                      "KEY_STATUS.ERROR after a load into a valid slot");
      access_line(1'b0, page_addr(PageRetire));

      retired_pages = '{page_addr(PageRetire), page_addr(PageRetire + 1)};
      other_pages = '{page_addr(PageXts128), page_addr(PageXts128 + 1)};
      keep_sent = 1'b1;
      active_generators = 4;
      fork
        generate_traffic(0, 50, retired_pages, 50, 0);
        generate_traffic(1, 50, retired_pages, 50, 0);
        generate_traffic(2, 70, other_pages, 50, 0);
        generate_traffic(3, 70, other_pages, 50, 0);
      join_none
      cycles(400);
      start_retire(10);
      retire_timed(10, running, done);
      model.retire_key(10);
      model.retiring[10] = 1'b0;
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
      keep_sent = 1'b0;
      apb.expect_read(RegKeyValidLo, 32'h1 << 1, 32'h1 << 10 | 32'h1 << 1,
                      "KEY_VALID after retirement");
      apb.expect_read(RegRetiredLo, 32'h1 << 10, 32'hffff_ffff, "RETIRED_LO after retirement");
      apb.expect_read(RegContainedLo, 32'h0, 32'hffff_ffff, "CONTAINED_LO after retirement");
      drain_retire_log(10, running, done);
      sent.delete();

      // later accesses under key 10 fail fast while key 1 goes on
      apb.write(RegFailfastCount, 32'h0);
      model.failfast_count = 0;
      active_generators = 1;
      fork
        generate_traffic(2, 30, other_pages, 50, 0);
      join_none
      access_line(1'b0, page_addr(PageRetire) + 12'h040);
      access_line(1'b1, page_addr(PageRetire) + 12'h080);
      send_and_wait(make_txn(1, 1'b0, page_addr(PageRetire + 1), 3, 6, BurstIncr));
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
      apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
      check_log("after retirement");

      // the slot takes a new key, and old ciphertext decrypts under it
      load_key(10, 1'b0);
      apb.expect_read(RegKeyValidLo, 32'h1 << 10, 32'h1 << 10, "KEY_VALID bit 10 after reload");
      apb.expect_read(RegRetiredLo, 32'h0, 32'hffff_ffff, "RETIRED_LO after reload");
      for (int k = 0; k < 128; k++) begin
        model.resync_line(line_idx_t'((page_addr(PageRetire) >> 6) + k));
      end
      apb.write(RegFailfastCount, 32'h0);
      model.failfast_count = 0;
      send_and_wait(make_txn(0, 1'b0, page_addr(PageRetire), 15, 6, BurstIncr));
      active_generators = 2;
      fork
        generate_traffic(0, 30, retired_pages, 50, 0);
        generate_traffic(2, 30, other_pages, 50, 0);
      join_none
      while (active_generators > 0) @(posedge ctl.clk);
      wait_idle();
      apb.expect_read(RegFailfastCount, 32'h0, 32'hffff, "FAILFAST_COUNT after reload");
      check_log("after reload");
      check_image("key retire and reload");
    endtask

    // review row 13: sequential full lines, ideal memory, eight pages
    task test_write_once_perf();
      real write_rate;
      real read_rate;
      bring_up();
      add_write_once_pages();
      ddr.set_ideal();
      port.set_ideal();
      max_outstanding = 64;
      for (int page = 0; page < 8; page++) access_line(1'b0, page_addr(PageWoFresh + page));

      port.clear_measurements();
      for (int page = 0; page < 8; page++) begin
        send(full_write(page % 4, page_addr(PageWoFresh + page), 64));
      end
      wait_idle();
      write_rate = real'(port.w_beats) / real'(port.last_w - port.first_w + 1);
      port.clear_measurements();
      for (int page = 0; page < 8; page++) begin
        send(make_txn(page % 4, 1'b0, page_addr(PageWoFresh + page), 63, 6, BurstIncr));
      end
      wait_idle();
      read_rate = real'(port.r_beats) / real'(port.last_r - port.first_r + 1);
      $display("measure: write-once write %0.3f lines per cycle over 512 lines (stated figure 0.50)",
               write_rate);
      $display("measure: write-once read %0.3f lines per cycle over 512 lines (stated figure 0.50)",
               read_rate);
      if (write_rate < 0.5) begin
        report.fail($sformatf("write-once write: %0.3f lines per cycle, stated 0.50", write_rate));
      end
      if (read_rate < 0.5) begin
        report.fail($sformatf("write-once read: %0.3f lines per cycle, stated 0.50", read_rate));
      end
      check_image("write-once throughput");
      check_log("write-once throughput");
    endtask

    // one XTS line read again and again by four initiators, one line per burst
    task hot_line(int page, string label);
      real rate;
      addr_t line;
      line = page_addr(page) + 12'h240;
      send_and_wait(make_txn(0, 1'b0, line, 0, 6, BurstIncr));
      port.clear_measurements();
      for (int n = 0; n < 512; n++) send(make_txn(n % 4, 1'b0, line, 0, 6, BurstIncr));
      wait_idle();
      rate = real'(port.r_beats) / real'(port.last_r - port.first_r + 1);
      $display("measure: %s %0.3f beats per cycle over %0d beats of one line (target at least 0.95)",
               label, rate, port.r_beats);
      if (rate < 0.95) report.fail($sformatf("%s: %0.3f beats per cycle, target 0.95", label, rate));
    endtask

    task test_hot_read();
      bring_up();
      ddr.set_ideal();
      port.set_ideal();
      max_outstanding = 128;
      hot_line(PageXts128, "hot line read AES-128");
      if (aes256_build) hot_line(PageXts256, "hot line read AES-256");
      // writes among the readers, each read checked against the model
      for (int n = 0; n < 512; n++) begin
        send(make_txn(n % 4, n % 16 == 5, page_addr(PageXts128) + 12'h240, 0, 6, BurstIncr));
      end
      wait_idle();
      check_image("hot line");
      check_log("hot line");
    endtask
    // command staged ahead of its push, so that the push lands on a chosen cycle
    task stage_command(addr_t addr, bit [63:0] data, bit [7:0] mask, bit all);
      apb.write(RegCmdAddrLo, addr[31:0]);
      apb.write(RegCmdAddrHi, 32'(addr[47:32]));
      apb.write(RegCmdDataLo, data[31:0]);
      apb.write(RegCmdDataHi, data[63:32]);
      apb.write(RegCmdArg, {15'h0, all, 8'h00, mask});
    endtask

    task collect_command(int opcode, string what, output longint done_cycle);
      bit [31:0] value;
      poll(RegCmdStatus, 32'h200, 32'h200, 2000, what);
      done_cycle = ctl.cycle;
      apb.read(RegCmdResult, value);
      if (value[3:0] != opcode || value[11:8] != CodeOk) begin
        report.fail($sformatf("%s: result opcode %0d code %0d", what, value[3:0], value[11:8]));
      end
      apb.write(RegCmdPop, 32'h1);
    endtask

    function ang_axi_txn line_read(addr_t page, int line);
      return make_txn($urandom_range(3, 0), 1'b0, page + addr_t'(line) * 64, 0, 6, BurstIncr);
    endfunction

    // read data against the plaintext under one key or the other
    function void check_keyed(ang_axi_txn txn, int old_key, int new_key, bit strict,
                              string what);
      line_idx_t line;
      line_t under_old;
      line_t under_new;
      line = line_idx_t'(txn.addr >> 6);
      if (txn.rdata.size() != 1 || txn.rresp[0] != RespOkay) return;
      under_new = model.xts_decrypt(6'(new_key), line, image.peek(line));
      under_old = model.xts_decrypt(6'(old_key), line, image.peek(line));
      if (txn.rdata[0] == under_new) return;
      if (!strict && txn.rdata[0] == under_old) return;
      report.fail($sformatf("%s: %s accepted at %0d returned %s", what, txn.describe(),
                            txn.accept_time,
                            txn.rdata[0] == under_old ? $sformatf("data under the old key %0d",
                                                                  old_key)
                                                      : "data under neither key"));
    endfunction

    task race_reads(addr_t page);
      ang_axi_txn txn;
      racer_running = 1'b1;
      while (racing) begin
        cycles($urandom_range(30, 4));
        if (!racing) break;
        txn = line_read(page, $urandom_range(63, 0));
        racers.push_back(txn);
        port.push(txn);
      end
      racer_running = 1'b0;
    endtask

    // page entries rewritten while a walk of their line is in flight
    task test_table_race();
      localparam int Rounds = 200;
      int race_key[2];
      addr_t pages[$];
      int page_key[$];
      addr_t page;
      int index;
      int old_key;
      int new_key;
      int variant;
      int delay;
      int fast_latency;
      int page_number;
      bit [63:0] entry_data;
      bit [7:0] entry_mask;
      addr_t entry_addr;
      ang_axi_txn first;
      ang_axi_txn later[$];
      longint write_done;
      longint unused_cycle;
      int in_flight;
      int saw_old;
      int racer_count;

      bring_up();
      ddr.set_ideal();
      port.set_ideal();
      race_key = '{1, 10};

      // one page per table line, so every round walks its own line
      for (int k = 1; k <= 16; k++) begin
        page_number = 64 * k + 40;
        pages.push_back(page_addr(page_number));
        page_key.push_back(race_key[k % 2]);
        set_page_entry(page_number, ModeXts, race_key[k % 2]);
        for (int line = 0; line < 64; line++) begin
          model.data_unchecked[line_idx_t'((page_addr(page_number) >> 6) + line)] = 1'b1;
        end
      end

      for (int round = 0; round < Rounds; round++) begin
        index = round % pages.size();
        page = pages[index];
        page_number = int'((page - prot_base) >> 12);
        old_key = page_key[index];
        new_key = old_key == race_key[0] ? race_key[1] : race_key[0];
        variant = round % 3;
        delay = $urandom_range(92, 0);
        invalidate_pages();

        entry_addr = (table_base + addr_t'(page_number)) & ~addr_t'(7);
        entry_data = '0;
        entry_data[8*(page_number%8)+:8] = {2'(ModeXts), 6'(new_key)};
        entry_mask = 8'(1 << (page_number % 8));
        stage_command(entry_addr, entry_data, entry_mask, 1'b0);

        // Slow memory for the walk and fast memory for the table write, so that
        // the walk's line returns anywhere from before the push to after the
        // table write's B.
        fast_latency = $urandom_range(30, 4);
        ddr.latency = delay + 2 * fast_latency + 60 + $urandom_range(80, 0) - 60;
        ddr.jitter = chance(25) ? $urandom_range(20, 1) : 0;
        first = line_read(page, $urandom_range(63, 0));
        racers.delete();
        racing = 1'b1;
        racer_running = 1'b1;
        port.push(first);
        fork
          race_reads(page);
        join_none
        cycles(8);
        ddr.latency = fast_latency;
        ddr.jitter = chance(25) ? $urandom_range(8, 1) : 0;
        cycles(delay);
        if (first.done_time < 0) in_flight++;
        apb.write(RegCmdPush, CmdTableWrite);
        if (variant != 0) begin
          stage_command(variant == 1 ? page : '0, '0, '0, variant == 2);
          apb.write(RegCmdPush, CmdInvalidatePages);
        end
        collect_command(CmdTableWrite, $sformatf("round %0d table write", round), write_done);
        model.table_write(entry_addr, entry_data, entry_mask);
        page_key[index] = new_key;
        if (variant != 0) begin
          collect_command(CmdInvalidatePages, $sformatf("round %0d invalidation", round),
                          unused_cycle);
        end
        racing = 1'b0;
        while (racer_running) @(posedge ctl.clk);

        // requests after completion, on the walked line and others
        later.delete();
        later.push_back(line_read(page, int'(first.addr[11:6])));
        later.push_back(line_read(page, $urandom_range(63, 0)));
        foreach (later[n]) send_and_wait(later[n]);
        wait_idle();

        check_keyed(first, old_key, new_key, 1'b0, $sformatf("round %0d first read", round));
        if (first.rdata.size() == 1 &&
            first.rdata[0] == model.xts_decrypt(6'(old_key), line_idx_t'(first.addr >> 6),
                                                image.peek(line_idx_t'(first.addr >> 6)))) begin
          saw_old++;
        end
        foreach (racers[n]) begin
          check_keyed(racers[n], old_key, new_key, racers[n].accept_time > write_done,
                      $sformatf("round %0d racing read", round));
        end
        racer_count += racers.size();
        foreach (later[n]) begin
          check_keyed(later[n], old_key, new_key, 1'b1, $sformatf("round %0d later read", round));
        end
        if (report.errors > 0) break;
      end

      check_log("table race");
      check_image("table race");
      $display("measure: table race, %0d rounds, first read in flight at the push in %0d, old entry seen by %0d, %0d racing reads",
               Rounds, in_flight, saw_old, racer_count);
    endtask

    `include "ang_top_tree_tests.svh"

    `include "ang_top_sweep_tests.svh"

    `include "ang_top_plan_tests.svh"
    `include "ang_top_extra_tests.svh"
    `include "ang_top_progress_tests.svh"
    `include "ang_top_lane_tests.svh"
    `include "tests/ang_top_wait_tests.svh"
    `include "tests/ang_top_progress2_tests.svh"
    `include "tests/ang_top_read_mix_tests.svh"
    `include "tests/ang_top_gap_tests.svh"
    `include "tests/ang_top_progress3_tests.svh"
    `include "tests/ang_top_port_rules_tests.svh"
    `include "tests/ang_top_lock_pressure_tests.svh"
    `include "tests/ang_top_lock_order_tests.svh"
    `include "tests/ang_top_line_spread_tests.svh"
    `include "tests/ang_top_lock_chain_tests.svh"
    `include "tests/ang_top_write_cap_tests.svh"
    `include "tests/ang_top_reg_reset_tests.svh"
  endclass

endpackage
