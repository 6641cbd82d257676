// Host memory, an AXI4 subordinate

`timescale 1ps / 1ps

module kao_tb_mem
  import kao_pkg::*;
  import kao_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [    AxiIdW-1:0] awid_i,
    input  logic [  AxiAddrW-1:0] awaddr_i,
    input  logic [   AxiLenW-1:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic [           3:0] awcache_i,
    input  logic [           2:0] awprot_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [  AxiDataW-1:0] wdata_i,
    input  logic [AxiDataW/8-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    output logic [    AxiIdW-1:0] bid_o,
    output logic [           1:0] bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    input  logic [    AxiIdW-1:0] arid_i,
    input  logic [  AxiAddrW-1:0] araddr_i,
    input  logic [   AxiLenW-1:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic [           3:0] arcache_i,
    input  logic [           2:0] arprot_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    output logic [    AxiIdW-1:0] rid_o,
    output logic [  AxiDataW-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned MaxReadsOutstanding = 4;
  localparam int unsigned EscBurstLen = EscRecordWords - 1;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    int unsigned len;
    longint unsigned due;
    longint unsigned issued;
  } burst_t;

  // Knobs, set by the test
  int unsigned seed = 1;
  int unsigned ready_percent = 70;
  int unsigned valid_percent = 80;
  int unsigned latency_min = 2;
  int unsigned latency_max = 20;
  bit write_hold = 0;
  logic [1:0] read_error[int unsigned];
  logic [1:0] write_error[int unsigned];

  // Read data held back at one word address, set by the test
  int unsigned hold_word = '1;
  int unsigned hold_cycles;
  longint unsigned hold_until;

  // Contents and observations
  logic [AxiDataW-1:0] mem[int unsigned];
  int unsigned read_words[int unsigned];
  longint unsigned read_taken[int unsigned];
  int unsigned read_beats;
  int unsigned read_bursts;
  int unsigned write_bursts;
  int unsigned reads_outstanding;
  int unsigned reads_outstanding_max;

  burst_t read_queue[$];
  burst_t write_addr_queue[$];
  logic [AxiDataW-1:0] write_data_queue[$][$];
  logic [AxiDataW-1:0] write_beats[$];
  burst_t response_queue[$];
  logic [1:0] response_resp[$];
  kao_tb_record response_record[$];
  int unsigned read_beat;

  // AXI stability of the manager's valid payloads
  logic aw_held_q;
  logic w_held_q;
  logic ar_held_q;
  logic [AxiAddrW+AxiLenW+AxiIdW-1:0] aw_payload_q;
  logic [AxiDataW+AxiDataW/8:0] w_payload_q;
  logic [AxiAddrW+AxiLenW+AxiIdW-1:0] ar_payload_q;

  kao_tb_rng rng;

  initial begin
    rng = new(seed, 23);
    awready_o = 1'b0;
    wready_o = 1'b0;
    arready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
  end

  function automatic void reseed(int unsigned value);
    seed = value;
    rng  = new(seed, 23);
  endfunction

  function automatic void write_word(logic [AxiAddrW-1:0] addr, logic [AxiDataW-1:0] data);
    mem[addr>>3] = data;
  endfunction

  function automatic logic [AxiDataW-1:0] read_word(logic [AxiAddrW-1:0] addr);
    if (!mem.exists(addr >> 3)) return 64'hBAD0_BAD0_BAD0_BAD0;
    return mem[addr>>3];
  endfunction

  function automatic void clear_observations();
    read_words.delete();
    read_taken.delete();
    read_beats = 0;
    read_bursts = 0;
    write_bursts = 0;
    reads_outstanding_max = 0;
  endfunction

  // Hold the beat of one word for a number of cycles from the first cycle it could leave
  function automatic void hold_read(logic [AxiAddrW-1:0] addr, int unsigned cycles);
    hold_word = addr >> 3;
    hold_cycles = cycles;
    hold_until = 0;
  endfunction

  function automatic bit read_held(int unsigned word);
    if (word != hold_word) return 0;
    if (hold_until == 0) hold_until = cycle + hold_cycles;
    return cycle < hold_until;
  endfunction

  function automatic longint unsigned due_time();
    return cycle + longint'(rng.between(latency_min, latency_max));
  endfunction

  // Burst rules common to both directions
  function automatic void check_burst(string channel, logic [AxiAddrW-1:0] addr,
                                      logic [AxiLenW-1:0] len, logic [2:0] size, logic [1:0] burst,
                                      logic [3:0] cache, logic [2:0] prot);
    longint unsigned end_addr = longint'(addr) + (longint'(len) + 1) * 8 - 1;
    if (size != 3'd3) tb_error($sformatf("%s: AxSIZE %0d, expected 3", channel, size));
    if (burst != 2'b01) tb_error($sformatf("%s: AxBURST %0d, expected INCR", channel, burst));
    if (cache != 4'b0011) tb_error($sformatf("%s: AxCACHE 0x%0h, expected 0x3", channel, cache));
    if (prot != 3'd0) tb_error($sformatf("%s: AxPROT %0d, expected 0", channel, prot));
    if (addr[2:0] != 3'd0)
      tb_error($sformatf("%s: address 0x%08h not 8-byte aligned", channel, addr));
    if ((longint'(addr) >> 12) != (end_addr >> 12)) begin
      tb_error($sformatf(
               "%s: burst 0x%08h length %0d crosses a 4 KB boundary", channel, addr, len + 1));
    end
  endfunction

  // Sample the manager in the preponed region and answer on the falling edge
  clocking cb @(posedge clk_i);
    default input #1step;
    input awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i, awvalid_i;
    input wdata_i, wstrb_i, wlast_i, wvalid_i, bready_i;
    input arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i, arvalid_i, rready_i;
  endclocking

  // Outputs of the next cycle, decided at the edge
  logic awready_next = 1'b0;
  logic wready_next = 1'b0;
  logic arready_next = 1'b0;
  logic [AxiIdW-1:0] bid_next = '0;
  logic [1:0] bresp_next = '0;
  logic bvalid_next = 1'b0;
  logic [AxiIdW-1:0] rid_next = '0;
  logic [AxiDataW-1:0] rdata_next = '0;
  logic [1:0] rresp_next = '0;
  logic rlast_next = 1'b0;
  logic rvalid_next = 1'b0;

  always @(negedge clk_i) begin
    awready_o <= awready_next;
    wready_o <= wready_next;
    arready_o <= arready_next;
    bid_o <= bid_next;
    bresp_o <= bresp_next;
    bvalid_o <= bvalid_next;
    rid_o <= rid_next;
    rdata_o <= rdata_next;
    rresp_o <= rresp_next;
    rlast_o <= rlast_next;
    rvalid_o <= rvalid_next;
  end

  // Channel rules and handshakes
  always @(cb) begin
    kao_tb_record answered_record;
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
      awready_next = 1'b0;
      wready_next = 1'b0;
      arready_next = 1'b0;
      rvalid_next = 1'b0;
      bvalid_next = 1'b0;
    end else begin

      // Check valid payloads stay put until taken
      if (aw_held_q && !cb.awvalid_i) tb_error("AW: AWVALID withdrawn before AWREADY");
      if (aw_held_q && cb.awvalid_i && aw_payload_q != {cb.awaddr_i, cb.awlen_i, cb.awid_i}) begin
        tb_error("AW: payload changed while AWVALID waited");
      end
      if (w_held_q && !cb.wvalid_i) tb_error("W: WVALID withdrawn before WREADY");
      if (w_held_q && cb.wvalid_i && w_payload_q != {cb.wdata_i, cb.wstrb_i, cb.wlast_i}) begin
        tb_error("W: payload changed while WVALID waited");
      end
      if (ar_held_q && !cb.arvalid_i) tb_error("AR: ARVALID withdrawn before ARREADY");
      if (ar_held_q && cb.arvalid_i && ar_payload_q != {cb.araddr_i, cb.arlen_i, cb.arid_i}) begin
        tb_error("AR: payload changed while ARVALID waited");
      end
      aw_held_q <= cb.awvalid_i && !awready_o;
      w_held_q <= cb.wvalid_i && !wready_o;
      ar_held_q <= cb.arvalid_i && !arready_o;
      aw_payload_q <= {cb.awaddr_i, cb.awlen_i, cb.awid_i};
      w_payload_q <= {cb.wdata_i, cb.wstrb_i, cb.wlast_i};
      ar_payload_q <= {cb.araddr_i, cb.arlen_i, cb.arid_i};

      // Read address
      if (cb.arvalid_i && arready_o) begin
        burst_t burst;
        check_burst("AR", cb.araddr_i, cb.arlen_i, cb.arsize_i, cb.arburst_i, cb.arcache_i, cb.arprot_i);
        if (cb.arid_i != '0) tb_error($sformatf("AR: ARID %0d, image reads use ID 0", cb.arid_i));
        burst.id   = cb.arid_i;
        burst.addr = cb.araddr_i;
        burst.len  = cb.arlen_i;
        burst.due  = due_time();
        read_queue.push_back(burst);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
        if (reads_outstanding > MaxReadsOutstanding) begin
          tb_error($sformatf("AR: %0d read bursts outstanding", reads_outstanding));
        end
      end

      // Read data
      if (rvalid_o && cb.rready_i) begin
        read_taken[(read_queue[0].addr>>3)+read_beat] = cycle;
        read_beats++;
        read_beat++;
        if (rlast_o) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          reads_outstanding--;
        end
      end

      // Write address
      if (cb.awvalid_i && awready_o) begin
        burst_t burst;
        check_burst("AW", cb.awaddr_i, cb.awlen_i, cb.awsize_i, cb.awburst_i, cb.awcache_i, cb.awprot_i);
        if (cb.awid_i != AxiIdW'(1))
          tb_error($sformatf("AW: AWID %0d, escalation writes use ID 1", cb.awid_i));
        if (cb.awlen_i != AxiLenW'(EscBurstLen)) begin
          tb_error($sformatf("AW: AWLEN %0d, a record is %0d beats", cb.awlen_i, EscRecordWords));
        end
        burst.id   = cb.awid_i;
        burst.addr = cb.awaddr_i;
        burst.len  = cb.awlen_i;
        burst.due  = 0;
        burst.issued = cycle;
        write_addr_queue.push_back(burst);
      end

      // Write data
      if (cb.wvalid_i && wready_o) begin
        if (cb.wstrb_i != '1) tb_error($sformatf("W: WSTRB 0x%0h, expected all ones", cb.wstrb_i));
        write_beats.push_back(cb.wdata_i);
        if (cb.wlast_i) begin
          write_data_queue.push_back(write_beats);
          write_beats.delete();
        end else if (write_beats.size() > 256) begin
          tb_error("W: more than 256 beats without WLAST");
          write_beats.delete();
        end
      end

      // Pair bursts, store them and queue the response
      while (write_addr_queue.size() != 0 && write_data_queue.size() != 0) begin
        automatic burst_t burst = write_addr_queue.pop_front();
        automatic logic [AxiDataW-1:0] data[$] = write_data_queue.pop_front();
        automatic kao_tb_record record = new();
        automatic logic [1:0] resp = RespOkay;
        if (data.size() != burst.len + 1) begin
          tb_error($sformatf("W: WLAST on beat %0d of a %0d-beat burst", data.size(), burst.len + 1
                   ));
        end
        if (write_error.exists(write_bursts)) resp = write_error[write_bursts];
        write_bursts++;
        foreach (data[beat]) mem[(burst.addr>>3)+beat] = data[beat];
        record.addr = burst.addr;
        record.id = burst.id;
        record.resp = resp;
        record.words = data;
        record.issued = burst.issued;
        esc_route(record);
        burst.due = due_time();
        response_queue.push_back(burst);
        response_resp.push_back(resp);
        response_record.push_back(record);
      end

      // Write response
      if (bvalid_o && cb.bready_i) begin
        void'(response_queue.pop_front());
        void'(response_resp.pop_front());
        answered_record = response_record.pop_front();
        answered_record.answered = cycle;
      end

      // Drive the next cycle's outputs
      awready_next = !write_hold && rng.chance(ready_percent);
      wready_next = !write_hold && rng.chance(ready_percent);
      arready_next = rng.chance(ready_percent);

      // Read beat, held until taken
      if (!(rvalid_o && !cb.rready_i)) begin
        automatic bit offer = read_queue.size() != 0 && read_queue[0].due <= cycle &&
            !read_held((read_queue[0].addr >> 3) + read_beat) && rng.chance(valid_percent);
        rvalid_next = offer;
        if (offer) begin
          automatic burst_t burst = read_queue[0];
          automatic int unsigned word = (burst.addr >> 3) + read_beat;
          rid_next = burst.id;
          rdata_next = read_word(AxiAddrW'(word << 3));
          rlast_next = (read_beat == burst.len);
          rresp_next = read_error.exists(word) ? read_error[word] : RespOkay;
          if (read_words.exists(word)) read_words[word]++;
          else read_words[word] = 1;
        end
      end

      // Write response, held until taken
      if (!(bvalid_o && !cb.bready_i)) begin
        automatic bit offer = response_queue.size() != 0 && response_queue[0].due <= cycle &&
            rng.chance(valid_percent);
        bvalid_next = offer;
        if (offer) begin
          bid_next = response_queue[0].id;
          bresp_next = response_resp[0];
        end
      end
    end
  end

  // The ports drop at the next falling edge, which the block in reset ignores
  always @(negedge rst_ni) begin
    read_queue.delete();
    write_addr_queue.delete();
    write_data_queue.delete();
    write_beats.delete();
    response_queue.delete();
    response_resp.delete();
    response_record.delete();
    read_beat = 0;
    reads_outstanding = 0;
  end

endmodule
