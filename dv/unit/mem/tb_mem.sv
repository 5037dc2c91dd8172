// ============================================================================
// tb_mem.sv : AXI master testbench with a reordering slave model
// ============================================================================

module tb_mem;
  import chf_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int TRAFFIC_CYCLES = 30000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int SOURCE_LIMIT = 6;
  localparam int PREFETCH_WAIT_BOUND = 14;
  localparam int FILL_WAIT_BOUND = 2;
  localparam int MAX_LATENCY = 60;
  localparam logic [31:0] READ_BASE = 32'h1000_0000;
  localparam logic [31:0] WRITE_BASE = 32'h4000_0000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 200) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================

  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [DATA_W-1:0] line_data(logic [31:0] addr);
    logic [DATA_W-1:0] data;
    for (int i = 0; i < 8; i++) data[32*i+:32] = mix({addr[31:5], 3'(i), 2'b01});
    return data;
  endfunction

  // Roughly one line in 50 answers an error, a few answer EXOKAY
  function automatic logic [1:0] line_resp(logic [31:0] addr);
    logic [31:0] h;
    h = mix(addr ^ 32'h5bd1_e995);
    if (h[5:0] == 6'd0) return AXI_SLVERR;
    if (h[5:0] == 6'd1) return AXI_DECERR;
    if (h[5:0] < 6'd5) return 2'b01;
    return AXI_OKAY;
  endfunction

  function automatic logic [1:0] write_resp(logic [31:0] addr);
    logic [31:0] h;
    h = mix(addr ^ 32'h1234_5678);
    if (h[4:0] == 5'd0) return AXI_SLVERR;
    if (h[4:0] == 5'd1) return AXI_DECERR;
    return AXI_OKAY;
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  axi_req_t                      axi_req;
  axi_resp_t                     axi_resp;
  logic         [RD_SOURCES-1:0] rd_req_valid;
  logic         [RD_SOURCES-1:0] rd_req_ready;
  mem_rd_req_t  [RD_SOURCES-1:0] rd_req;
  logic         [RD_SOURCES-1:0] rd_beat_valid;
  logic         [RD_SOURCES-1:0] rd_beat_ready;
  mem_rd_beat_t [RD_SOURCES-1:0] rd_beat;
  logic         [WR_SOURCES-1:0] wr_req_valid;
  logic         [WR_SOURCES-1:0] wr_req_ready;
  mem_wr_req_t  [WR_SOURCES-1:0] wr_req;
  logic         [WR_SOURCES-1:0] wr_resp_valid;
  logic         [WR_SOURCES-1:0] wr_resp_error;
  err_vec_t                      error;
  logic                          idle;

  chf_mem #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_req_o      (axi_req),
      .axi_resp_i     (axi_resp),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready),
      .rd_beat_o      (rd_beat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_error_o(wr_resp_error),
      .error_o        (error),
      .idle_o         (idle)
  );

  // ==========================================================================
  // Read sources
  // ==========================================================================

  typedef struct {
    logic [31:0] addr;
    int          beats;
    int          next;
    logic        split;
    logic [31:0] seen;
  } read_t;

  read_t read_open[RD_SOURCES][int];
  int    read_tag_next[RD_SOURCES];
  int    read_issued;
  int    read_done;
  int    read_error_beats[RD_SOURCES];
  int    wait_grants[RD_SOURCES];
  int    split_requests;
  logic  traffic;

  function automatic mem_rd_req_t new_read(int source);
    mem_rd_req_t request;
    int          page;
    int          line;
    int          beats;
    page = $urandom_range(15, 0);
    if (chance(50)) line = 127 - $urandom_range(40, 0);
    else line = $urandom_range(127, 0);
    if (chance(50)) beats = $urandom_range(32, 1);
    else if (source == RD_BRICK) beats = 16;
    else if (source == RD_RAY || source == RD_LIST) beats = $urandom_range(8, 1);
    else beats = 1;
    request.addr            = READ_BASE + 32'(page * 4096 + line * 32);
    request.beats_minus_one = 5'(beats - 1);
    request.tag             = 8'(read_tag_next[source]);
    return request;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid  <= '0;
      rd_beat_ready <= '0;
      for (int s = 0; s < RD_SOURCES; s++) begin
        read_tag_next[s] = 0;
        wait_grants[s]   = 0;
      end
    end else begin
      // Arbitration bound: grants to others while a request waits
      for (int s = 0; s < RD_SOURCES; s++) begin
        if (rd_req_valid[s] && !rd_req_ready[s] && (|rd_req_ready)) wait_grants[s]++;
        if (rd_req_ready[s]) wait_grants[s] = 0;
        if (wait_grants[s] > ((s == RD_BRICK || s == RD_IND) ? FILL_WAIT_BOUND :
                              PREFETCH_WAIT_BOUND)) begin
          fail($sformatf("read source %0d waited %0d grants", s, wait_grants[s]));
          wait_grants[s] = 0;
        end
      end

      for (int s = 0; s < RD_SOURCES; s++) begin
        if (rd_req_valid[s] && rd_req_ready[s]) begin
          read_t entry;
          entry.addr = rd_req[s].addr;
          entry.beats = int'(rd_req[s].beats_minus_one) + 1;
          entry.next = 0;
          entry.seen = '0;
          entry.split = (13'(entry.addr[11:0]) + 13'(entry.beats * 32) > 13'd4096) ||
              entry.beats > 16;
          if (read_open[s].exists(int'(rd_req[s].tag))) fail("tag reused while open");
          read_open[s][int'(rd_req[s].tag)] = entry;
          if ($test$plusargs("trace")) begin
            $display("%0d REQ source %0d tag %0d addr %h beats %0d", cycle, s, rd_req[s].tag,
                     entry.addr, entry.beats);
          end
          read_issued++;
          if (entry.split) split_requests++;
          rd_req_valid[s] <= 1'b0;
        end
        if (!(rd_req_valid[s] && !rd_req_ready[s]) && traffic && chance(
                30
            ) && read_open[s].num() < SOURCE_LIMIT) begin
          while (read_open[s].exists(
              read_tag_next[s]
          ))
          read_tag_next[s] = (read_tag_next[s] + 1) & 255;
          rd_req[s]       <= new_read(s);
          rd_req_valid[s] <= 1'b1;
          read_tag_next[s] = (read_tag_next[s] + 1) & 255;
        end
        rd_beat_ready[s] <= (s == RD_BRICK) ? (chance(70)) : 1'b1;
      end
    end
  end

  // Beats: data, tag, beat number, last and error. Bursts of a split request may
  // return in any order, so each beat number is checked to arrive exactly once.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < RD_SOURCES; s++) begin
        if (rd_beat_valid[s] && rd_beat_ready[s]) begin
          int          tag;
          int          beat;
          logic [31:0] addr;
          tag  = int'(rd_beat[s].tag);
          beat = int'(rd_beat[s].beat);
          if (!read_open[s].exists(tag)) begin
            fail($sformatf("source %0d beat for unknown tag %0d", s, tag));
          end else begin
            addr = read_open[s][tag].addr + 32'(beat * 32);
            if (beat >= read_open[s][tag].beats || read_open[s][tag].seen[beat]) begin
              fail($sformatf("source %0d tag %0d beat %0d out of range or repeated", s, tag, beat));
            end else begin
              read_open[s][tag].seen[beat] = 1'b1;
            end
            if (!read_open[s][tag].split && beat != read_open[s][tag].next) begin
              fail($sformatf(
                   "source %0d tag %0d beat %0d, expected %0d", s, tag, beat, read_open[s][tag].next
                   ));
            end
            if (rd_beat[s].data != line_data(addr)) begin
              fail($sformatf("source %0d tag %0d beat %0d data wrong", s, tag, beat));
            end
            if (rd_beat[s].error != line_resp(addr) [1]) begin
              fail($sformatf("source %0d tag %0d beat %0d error flag wrong", s, tag, beat));
            end
            if (rd_beat[s].last != (beat == read_open[s][tag].beats - 1)) begin
              fail($sformatf("source %0d tag %0d beat %0d last flag wrong", s, tag, beat));
            end
            if (rd_beat[s].error) read_error_beats[s]++;
            read_open[s][tag].next++;
            if (read_open[s][tag].next == read_open[s][tag].beats) begin
              read_open[s].delete(tag);
              read_done++;
            end
          end
        end
        if (rd_beat_valid[s] && s != RD_BRICK && !rd_beat_ready[s]) fail("beat not taken");
      end
      if (!$onehot0(rd_beat_valid)) fail("beat valid on two sources");
    end
  end

  // ==========================================================================
  // AXI read slave
  // ==========================================================================

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [31:0]         addr;
    int                  beats;
    int                  sent;
    int                  due;
  } burst_t;

  logic   ar_ready;
  logic   r_valid;
  axi_r_t r_channel;
  logic   aw_ready;
  logic   w_ready;
  logic   b_valid;
  axi_b_t b_channel;

  always_comb begin
    axi_resp          = '0;
    axi_resp.ar_ready = ar_ready;
    axi_resp.r_valid  = r_valid;
    axi_resp.r        = r_channel;
    axi_resp.aw_ready = aw_ready;
    axi_resp.w_ready  = w_ready;
    axi_resp.b_valid  = b_valid;
    axi_resp.b        = b_channel;
  end

  burst_t                bursts      [            $];
  logic                  id_open     [1 << AXI_ID_W];
  int                    r_index;
  int                    ar_count;
  int                    max_open;
  int                    interleaved;
  logic   [AXI_ID_W-1:0] last_r_id;
  logic                  last_r_mid;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready  <= 1'b0;
      r_valid   <= 1'b0;
      r_channel <= '0;
      bursts.delete();
      for (int i = 0; i < (1 << AXI_ID_W); i++) id_open[i] = 1'b0;
      last_r_mid = 1'b0;
    end else begin
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        burst_t  burst;
        axi_ax_t ar;
        ar = axi_req.ar;
        if (ar.size != 3'd5 || ar.burst != 2'b01) fail("AR size or burst type wrong");
        if (ar.len > 8'd15) fail("AR longer than 16 beats");
        if (ar.addr[4:0] != 0) fail("AR not 32-byte aligned");
        if (13'(ar.addr[11:0]) + 13'((int'(ar.len) + 1) * 32) > 13'd4096) fail("AR crosses 4 KB");
        if (id_open[ar.id]) fail($sformatf("ARID %0d reused while open", ar.id));
        id_open[ar.id] = 1'b1;
        burst.id    = ar.id;
        burst.addr  = ar.addr;
        burst.beats = int'(ar.len) + 1;
        burst.sent  = 0;
        burst.due   = cycle + $urandom_range(MAX_LATENCY, 2);
        bursts.push_back(burst);
        ar_count++;
        if (bursts.size() > max_open) max_open = bursts.size();
        if (bursts.size() > int'(CFG.reads)) begin
          fail($sformatf("%0d reads open, more than the tracker holds", bursts.size()));
        end
        if ($test$plusargs("trace"))
          $display("%0d AR id %0d addr %h len %0d", cycle, ar.id, ar.addr, ar.len);
      end
      ar_ready <= (chance(75));

      if (axi_resp.r_valid && axi_req.r_ready) begin
        r_index = -1;
        foreach (bursts[i]) if (bursts[i].id == axi_resp.r.id) r_index = i;
        if ($test$plusargs("trace")) begin
          $display("%0d R id %0d last %0d", cycle, axi_resp.r.id, axi_resp.r.last);
        end
        bursts[r_index].sent++;
        if (last_r_mid && axi_resp.r.id != last_r_id) interleaved++;
        last_r_id  = axi_resp.r.id;
        last_r_mid = !axi_resp.r.last;
        if (bursts[r_index].sent == bursts[r_index].beats) begin
          id_open[bursts[r_index].id] = 1'b0;
          bursts.delete(r_index);
        end
        r_valid <= 1'b0;
      end

      // Any due burst may send next, so IDs interleave and reorder
      if (!(axi_resp.r_valid && !axi_req.r_ready) && chance(80)) begin
        int ready_list[$];
        ready_list.delete();
        for (int i = 0; i < bursts.size(); i++) if (bursts[i].due <= cycle) ready_list.push_back(i);
        if (ready_list.size() != 0) begin
          logic [31:0] addr;
          r_index = ready_list[$urandom_range(ready_list.size()-1, 0)];
          addr = bursts[r_index].addr + 32'(bursts[r_index].sent * 32);
          r_valid        <= 1'b1;
          r_channel.id   <= bursts[r_index].id;
          r_channel.data <= line_data(addr);
          r_channel.resp <= line_resp(addr);
          r_channel.last <= bursts[r_index].sent + 1 == bursts[r_index].beats;
        end
      end
    end
  end

  // ==========================================================================
  // Write sources
  // ==========================================================================

  mem_wr_req_t write_expect      [WR_SOURCES] [$];
  int          write_issued;
  int          write_full_cycles;
  int          write_open;
  int          write_error_resps [WR_SOURCES];

  function automatic mem_wr_req_t new_write(int source);
    mem_wr_req_t request;
    request.addr = WRITE_BASE + {16'($urandom), 13'($urandom), 3'b0};
    request.data = {$urandom, $urandom};
    if (source == WR_RESULT) request.strb = 8'hFF;
    else request.strb = chance(50) ? 8'h0F : 8'hF0;
    return request;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_valid <= '0;
    end else begin
      for (int s = 0; s < WR_SOURCES; s++) begin
        if (wr_req_valid[s] && !wr_req_ready[s] && write_open == 64) write_full_cycles++;
        if (wr_req_valid[s] && wr_req_ready[s]) begin
          write_expect[s].push_back(wr_req[s]);
          write_issued++;
          write_open++;
          wr_req_valid[s] <= 1'b0;
        end
        if (!(wr_req_valid[s] && !wr_req_ready[s]) && traffic && chance(40)) begin
          wr_req[s]       <= new_write(s);
          wr_req_valid[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // AXI write slave
  // ==========================================================================

  typedef struct {
    int         source;
    logic [1:0] resp;
    int         due;
  } response_t;

  axi_ax_t   aw_queue   [$];
  axi_w_t    w_queue    [$];
  response_t b_queue    [$];
  response_t resp_expect[$];
  int        aw_w_split;

  function automatic logic placement_ok(axi_ax_t aw, axi_w_t w, mem_wr_req_t request);
    int          lane;
    logic [31:0] strb;
    lane = int'(request.addr[4:3]);
    strb = 32'(request.strb) << (8 * lane);
    if (aw.addr != {request.addr[31:5], 5'b0}) return 1'b0;
    if (w.strb != strb) return 1'b0;
    for (int b = 0; b < 8; b++) begin
      if (request.strb[b] && w.data[64*lane+8*b+:8] != request.data[8*b+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready  <= 1'b0;
      w_ready   <= 1'b0;
      b_valid   <= 1'b0;
      b_channel <= '0;
    end else begin
      if (axi_req.aw_valid && axi_resp.aw_ready) aw_queue.push_back(axi_req.aw);
      if (axi_req.w_valid && axi_resp.w_ready) w_queue.push_back(axi_req.w);
      if ((axi_req.aw_valid && axi_resp.aw_ready) != (axi_req.w_valid && axi_resp.w_ready)) begin
        aw_w_split++;
      end
      aw_ready <= (chance(70));
      w_ready  <= (chance(70));

      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        axi_ax_t   aw;
        axi_w_t    w;
        response_t response;
        aw = aw_queue.pop_front();
        w  = w_queue.pop_front();
        if (aw.len != 0 || aw.size != 3'd5 || aw.burst != 2'b01 || aw.id != 0)
          fail("AW shape wrong");
        if (!w.last) fail("W without last");
        response.source = -1;
        for (int s = 0; s < WR_SOURCES; s++) begin
          if (response.source < 0 && write_expect[s].size() != 0 && placement_ok(
                  aw, w, write_expect[s][0]
              )) begin
            response.source = s;
            response.resp   = write_resp(write_expect[s][0].addr);
            void'(write_expect[s].pop_front());
          end
        end
        if (response.source < 0) begin
          fail($sformatf("write to %h does not match the next write of either source", aw.addr));
        end else begin
          response.due = cycle +
              ($urandom_range(499, 0) == 0 ? 400 : $urandom_range(MAX_LATENCY, 1));
          b_queue.push_back(response);
          resp_expect.push_back(response);
        end
      end

      if (axi_resp.b_valid && axi_req.b_ready) begin
        void'(b_queue.pop_front());
        b_valid <= 1'b0;
      end
      if (!(axi_resp.b_valid && !axi_req.b_ready)) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && chance(80)) begin
          b_valid        <= 1'b1;
          b_channel.id   <= '0;
          b_channel.resp <= b_queue[0].resp;
        end
      end
    end
  end

  // Responses to sources, in order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < WR_SOURCES; s++) begin
        if (wr_resp_valid[s]) begin
          if (resp_expect.size() == 0) begin
            fail("write response with none expected");
          end else begin
            response_t response;
            response = resp_expect.pop_front();
            write_open--;
            if (response.source != s) fail("write response routed to the wrong source");
            if (wr_resp_error[s] != response.resp[1]) fail("write response error flag wrong");
            if (wr_resp_error[s]) write_error_resps[s]++;
          end
        end
        if (wr_resp_error[s] && !wr_resp_valid[s]) fail("write error without response");
      end
    end
  end

  // ==========================================================================
  // Error pulses and AXI stability
  // ==========================================================================

  int        error_pulses[ERR_BITS];
  axi_req_t  last_req;
  axi_resp_t last_resp;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < ERR_BITS; b++) if (error[b]) error_pulses[b]++;
      if (last_req.ar_valid && !last_resp.ar_ready &&
          !(axi_req.ar_valid && axi_req.ar == last_req.ar)) begin
        fail("AR changed before it was accepted");
      end
      if (last_req.aw_valid && !last_resp.aw_ready &&
          !(axi_req.aw_valid && axi_req.aw == last_req.aw)) begin
        fail("AW changed before it was accepted");
      end
      if (last_req.w_valid && !last_resp.w_ready && !(axi_req.w_valid && axi_req.w == last_req.w)) begin
        fail("W changed before it was accepted");
      end
    end
    last_req  <= rst_n ? axi_req : '0;
    last_resp <= axi_resp;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int drained;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    cycle   = 0;
    traffic = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("not idle after reset");
    traffic <= 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    traffic <= 1'b0;

    drained = 0;
    while (drained < DRAIN_CYCLES) begin
      int open;
      @(posedge clk);
      drained++;
      open = 0;
      for (int s = 0; s < RD_SOURCES; s++) open += read_open[s].num();
      if (open == 0 && resp_expect.size() == 0 && rd_req_valid == '0 && wr_req_valid == '0 &&
          write_expect[0].size() == 0 && write_expect[1].size() == 0 && idle) begin
        break;
      end
    end
    repeat (4) @(posedge clk);

    if (drained >= DRAIN_CYCLES) fail("traffic did not drain");
    if (!idle) fail("not idle after the traffic drained");
    for (int s = 0; s < RD_SOURCES; s++) begin
      if (error_pulses[ERR_DESC_READ+s] != read_error_beats[s]) begin
        fail($sformatf(
             "read error pulses %0d, beats with errors %0d on source %0d",
             error_pulses[ERR_DESC_READ+s],
             read_error_beats[s],
             s
             ));
      end
    end
    if (error_pulses[ERR_RESULT_WRITE] != write_error_resps[WR_RESULT] ||
        error_pulses[ERR_STATUS_WRITE] != write_error_resps[WR_STATUS]) begin
      fail("write error pulses do not match the error responses");
    end
    for (int b = ERR_STATUS_WRITE + 1; b < ERR_BITS; b++) begin
      if (error_pulses[b] != 0) fail($sformatf("error bit %0d pulsed", b));
    end
    if (split_requests == 0 || interleaved == 0 || aw_w_split == 0 || read_done < 1000 ||
        write_issued < 1000 || write_full_cycles == 0) begin
      fail("traffic did not cover splits, interleaving or split AW and W");
    end

    $display("reads %0d (%0d split) in %0d bursts, most open %0d, interleaved %0d", read_done,
             split_requests, ar_count, max_open, interleaved);
    $display("writes %0d, cycles held at 64 open writes %0d", write_issued, write_full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_mem failed");
    end
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
