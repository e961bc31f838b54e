module msw_axi_mem #(
    parameter int MAX_WRITE_BEATS = 256,
    parameter bit ZERO_FILL = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp
);

  localparam int BEAT_BYTES = 32;
  localparam int MAX_READS = 16;
  localparam int WRITE_BUFFER_BEATS = 64;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit is_write;
    logic [1:0] resp;
    int count;
  } error_range_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit is_write;
  } hold_range_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } write_window_t;

  typedef struct {
    int serial;
    logic [3:0] id;
    longint unsigned addr;
    int beats;
    int beat;
    longint ready_at;
    logic [1:0] resp[$];
    bit held;
  } read_t;

  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int beats;
    int beat;
    logic [1:0] resp;
    bit held;
  } write_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    logic last;
  } write_beat_t;

  typedef struct {
    int serial;
    logic [3:0] id;
    logic [1:0] resp;
    longint ready_at;
    bit held;
  } bresp_t;

  // settings
  int latency_min = 2;
  int latency_max = 24;
  int ready_permille = 200;
  int valid_gap_permille = 100;
  bit interleave = 1;
  bit check_writes = 0;
  bit stall_writes = 0;

  error_range_t errors_by_range[$];
  hold_range_t holds[$];
  write_window_t write_windows[$];

  // contents and traffic
  byte unsigned memory[longint unsigned];
  read_t reads[$];
  write_t writes[$];
  write_beat_t write_beats[$];
  bresp_t responses[$];
  int serial_count = 0;
  int current_read = -1;
  int current_response = -1;
  longint cycle = 0;
  int protocol_errors = 0;

  longint first_read_cycle = -1;
  longint first_write_cycle = -1;
  longint last_b_cycle = -1;
  longint read_count = 0;
  longint write_count = 0;
  longint read_error_count = 0;
  longint unsigned last_error_addr = 0;
  int last_error_beats = 0;
  longint write_error_count = 0;
  int beat_writes[longint unsigned];
  bit written[longint unsigned];

  // ranges that answer EXOKAY
  error_range_t exokay_by_range[$];

  // host-side access

  function automatic byte unsigned peek(input longint unsigned addr);
    if (memory.exists(addr)) return memory[addr];
    if (ZERO_FILL) return 8'h00;
    return byte'(addr * 8'h5B + 8'h3C);
  endfunction

  function automatic void poke(input longint unsigned addr, input byte unsigned value);
    memory[addr] = value;
  endfunction

  function automatic int unsigned peek32(input longint unsigned addr);
    return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
  endfunction

  function automatic void poke32(input longint unsigned addr, input int unsigned value);
    for (int k = 0; k < 4; k++) poke(addr + k, byte'(value >> (8 * k)));
  endfunction

  function automatic void poke_nibble(input longint unsigned addr, input int index,
                                      input byte unsigned code);
    byte unsigned value;
    value = memory.exists(addr + index / 2) ? memory[addr+index/2] : 8'h00;
    if (index % 2 == 0) value = {value[7:4], code[3:0]};
    else value = {code[3:0], value[3:0]};
    memory[addr+index/2] = value;
  endfunction

  function automatic void add_error(input longint unsigned lo, input longint unsigned hi,
                                    input bit is_write, input logic [1:0] resp, input int count);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.is_write = is_write;
    range.resp = resp;
    range.count = count;
    errors_by_range.push_back(range);
  endfunction

  function automatic void remove_errors(input longint unsigned lo, input longint unsigned hi,
                                        input bit is_write);
    for (int k = errors_by_range.size() - 1; k >= 0; k--) begin
      if (errors_by_range[k].is_write == is_write && errors_by_range[k].lo >= lo &&
          errors_by_range[k].hi <= hi)
        errors_by_range.delete(k);
    end
  endfunction

  function automatic void add_hold(input longint unsigned lo, input longint unsigned hi,
                                   input bit is_write);
    hold_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.is_write = is_write;
    holds.push_back(range);
  endfunction

  // held transfers answer from the next cycle on, and new ones are held while the ranges stay
  function automatic void release_held();
    foreach (reads[k]) reads[k].held = 0;
    foreach (writes[k]) writes[k].held = 0;
    foreach (responses[k]) responses[k].held = 0;
  endfunction

  function automatic void release_holds();
    holds.delete();
    release_held();
  endfunction

  function automatic void allow_writes(input longint unsigned lo, input longint unsigned hi);
    write_window_t window;
    window.lo = lo;
    window.hi = hi;
    write_windows.push_back(window);
  endfunction

  function automatic void set_fixed_latency(input int cycles);
    latency_min = cycles;
    latency_max = cycles;
    ready_permille = 0;
    valid_gap_permille = 0;
  endfunction

  // a beat or write that no error range claims answers EXOKAY inside the range, which counts once
  // per burst like an error range
  function automatic void add_exokay(input longint unsigned lo, input longint unsigned hi,
                                     input bit is_write, input int count);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.is_write = is_write;
    range.resp = 2'b01;
    range.count = count;
    exokay_by_range.push_back(range);
  endfunction

  function automatic void exokay_reads(input longint unsigned addr, input int beats,
                                       inout logic [1:0] resp[$]);
    bit counted[int];
    for (int beat = 0; beat < beats; beat++) begin
      if (resp[beat] != 2'b00) continue;
      foreach (exokay_by_range[k]) begin
        if (!exokay_by_range[k].is_write && exokay_by_range[k].count != 0 &&
            addr + beat * BEAT_BYTES <= exokay_by_range[k].hi &&
            addr + beat * BEAT_BYTES + BEAT_BYTES - 1 >= exokay_by_range[k].lo) begin
          resp[beat] = 2'b01;
          counted[k] = 1;
          break;
        end
      end
    end
    foreach (counted[k]) if (exokay_by_range[k].count > 0) exokay_by_range[k].count--;
  endfunction

  function automatic logic [1:0] exokay_write(input longint unsigned lo, input longint unsigned hi,
                                              input logic [1:0] resp);
    if (resp != 2'b00) return resp;
    foreach (exokay_by_range[k]) begin
      if (exokay_by_range[k].is_write && exokay_by_range[k].count != 0 &&
          lo <= exokay_by_range[k].hi && hi >= exokay_by_range[k].lo) begin
        if (exokay_by_range[k].count > 0) exokay_by_range[k].count--;
        return 2'b01;
      end
    end
    return resp;
  endfunction

  // transfer rules

  function automatic int draw_latency();
    return $urandom_range(latency_min, latency_max);
  endfunction

  function automatic bit chance(input int permille);
    return permille != 0 && $urandom_range(0, 999) < permille;
  endfunction

  function automatic logic [1:0] error_for(input longint unsigned lo, input longint unsigned hi,
                                           input bit is_write);
    foreach (errors_by_range[k]) begin
      if (errors_by_range[k].is_write == is_write && errors_by_range[k].count != 0 &&
          lo <= errors_by_range[k].hi && hi >= errors_by_range[k].lo) begin
        if (errors_by_range[k].count > 0) errors_by_range[k].count--;
        return errors_by_range[k].resp;
      end
    end
    return 2'b00;
  endfunction

  // only the beats that touch an error range fail, and the range counts once per burst
  function automatic void read_errors(input longint unsigned addr, input int beats,
                                      output logic [1:0] resp[$]);
    logic [1:0] beat_resp;
    bit counted[int];
    resp.delete();
    for (int beat = 0; beat < beats; beat++) begin
      beat_resp = 2'b00;
      foreach (errors_by_range[k]) begin
        if (!errors_by_range[k].is_write && errors_by_range[k].count != 0 &&
            addr + beat * BEAT_BYTES <= errors_by_range[k].hi &&
            addr + beat * BEAT_BYTES + BEAT_BYTES - 1 >= errors_by_range[k].lo) begin
          beat_resp  = errors_by_range[k].resp;
          counted[k] = 1;
          break;
        end
      end
      resp.push_back(beat_resp);
    end
    foreach (counted[k]) if (errors_by_range[k].count > 0) errors_by_range[k].count--;
  endfunction

  function automatic bit held_for(input longint unsigned lo, input longint unsigned hi,
                                  input bit is_write);
    foreach (holds[k]) begin
      if (holds[k].is_write == is_write && lo <= holds[k].hi && hi >= holds[k].lo) return 1;
    end
    return 0;
  endfunction

  function automatic void protocol_error(input string message);
    protocol_errors++;
    $error("%m: %s", message);
  endfunction

  function automatic void check_burst(input string channel, input longint unsigned addr,
                                      input int beats, input logic [2:0] size,
                                      input logic [1:0] burst);
    if (size != 3'd5) protocol_error($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) protocol_error($sformatf("%s burst type %0d", channel, burst));
    if (addr % BEAT_BYTES != 0)
      protocol_error($sformatf("%s address 0x%0h unaligned", channel, addr));
    if ((addr >> 12) != ((addr + beats * BEAT_BYTES - 1) >> 12))
      protocol_error($sformatf("%s burst at 0x%0h of %0d beats crosses 4 KiB", channel, addr, beats
                     ));
    if (channel == "AW" && beats > MAX_WRITE_BEATS)
      protocol_error($sformatf("AW burst of %0d beats", beats));
  endfunction

  function automatic bit write_allowed(input longint unsigned addr);
    foreach (write_windows[k]) begin
      if (addr >= write_windows[k].lo && addr <= write_windows[k].hi) return 1;
    end
    return 0;
  endfunction

  function automatic void accept_read();
    read_t read;
    read.serial = serial_count++;
    read.id = arid;
    read.addr = araddr;
    read.beats = int'(arlen) + 1;
    read.beat = 0;
    read.ready_at = cycle + draw_latency();
    read_errors(araddr, read.beats, read.resp);
    read.held = held_for(araddr, araddr + read.beats * BEAT_BYTES - 1, 0);
    check_burst("AR", araddr, read.beats, arsize, arburst);
    if (reads.size() >= MAX_READS) protocol_error("more than 16 reads outstanding");
    if (read.resp.or() != 2'b00) begin
      read_error_count++;
      last_error_addr  = araddr;
      last_error_beats = read.beats;
    end
    exokay_reads(araddr, read.beats, read.resp);
    if (first_read_cycle < 0) first_read_cycle = cycle;
    read_count++;
    reads.push_back(read);
  endfunction

  function automatic void accept_write();
    write_t write;
    write.id = awid;
    write.addr = awaddr;
    write.beats = int'(awlen) + 1;
    write.beat = 0;
    write.resp = error_for(awaddr, awaddr + write.beats * BEAT_BYTES - 1, 1);
    write.held = held_for(awaddr, awaddr + write.beats * BEAT_BYTES - 1, 1);
    check_burst("AW", awaddr, write.beats, awsize, awburst);
    if (write.resp != 2'b00) write_error_count++;
    write.resp = exokay_write(awaddr, awaddr + write.beats * BEAT_BYTES - 1, write.resp);
    if (first_write_cycle < 0) first_write_cycle = cycle;
    write_count++;
    writes.push_back(write);
  endfunction

  // match buffered W beats to the oldest open write
  function automatic void drain_write_beats();
    bresp_t response;
    longint unsigned base;
    longint latest;
    while (writes.size() > 0 && write_beats.size() > 0) begin
      base = writes[0].addr + writes[0].beat * BEAT_BYTES;
      beat_writes[base] = beat_writes.exists(base) ? beat_writes[base] + 1 : 1;
      for (int k = 0; k < BEAT_BYTES; k++) begin
        if (!write_beats[0].strb[k]) continue;
        if (check_writes && !write_allowed(base + k))
          protocol_error($sformatf("write to 0x%0h outside every buffer", base + k));
        // EXOKAY is a success, so its data is stored
        if (!writes[0].resp[1]) begin
          memory[base+k]  = write_beats[0].data[8*k+:8];
          written[base+k] = 1;
        end
      end
      if (write_beats[0].last != (writes[0].beat == writes[0].beats - 1))
        protocol_error(
            $sformatf(
            "WLAST %0d on beat %0d of %0d", write_beats[0].last, writes[0].beat, writes[0].beats));
      writes[0].beat++;
      void'(write_beats.pop_front());
      if (writes[0].beat == writes[0].beats) begin
        response.serial = serial_count++;
        response.id = writes[0].id;
        response.resp = writes[0].resp;
        response.held = writes[0].held;
        latest = cycle + draw_latency();
        foreach (responses[k]) begin
          if (responses[k].id == response.id && responses[k].ready_at > latest)
            latest = responses[k].ready_at;
        end
        response.ready_at = latest;
        responses.push_back(response);
        void'(writes.pop_front());
      end
    end
  endfunction

  function automatic int pick_read();
    int choices [$];
    bit blocked;
    foreach (reads[k]) begin
      if (reads[k].held || reads[k].ready_at > cycle) continue;
      blocked = 0;
      for (int n = 0; n < k; n++) if (reads[n].id == reads[k].id) blocked = 1;
      if (!blocked) choices.push_back(reads[k].serial);
      if (!interleave && choices.size() > 0) break;
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  function automatic int pick_response();
    int choices [$];
    bit blocked;
    foreach (responses[k]) begin
      if (responses[k].held || responses[k].ready_at > cycle) continue;
      blocked = 0;
      for (int n = 0; n < k; n++) if (responses[n].id == responses[k].id) blocked = 1;
      if (!blocked) choices.push_back(responses[k].serial);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  function automatic int read_position(input int serial);
    foreach (reads[k]) if (reads[k].serial == serial) return k;
    return -1;
  endfunction

  function automatic int response_position(input int serial);
    foreach (responses[k]) if (responses[k].serial == serial) return k;
    return -1;
  endfunction

  function automatic logic [255:0] beat_data(input longint unsigned addr);
    logic [255:0] data;
    for (int k = 0; k < BEAT_BYTES; k++) data[8*k+:8] = peek(addr + k);
    return data;
  endfunction

  function automatic void clear_traffic();
    reads.delete();
    writes.delete();
    write_beats.delete();
    responses.delete();
    current_read = -1;
    current_response = -1;
  endfunction

  // channels

  always @(posedge clk) begin
    int position;
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear_traffic();
      arready <= 0;
      awready <= 0;
      wready  <= 0;
      rvalid  <= 0;
      bvalid  <= 0;
      rid     <= 0;
      rdata   <= 0;
      rresp   <= 0;
      rlast   <= 0;
      bid     <= 0;
      bresp   <= 0;
    end else begin
      if (arvalid && arready) accept_read();
      if (awvalid && awready) accept_write();
      if (wvalid && wready) write_beats.push_back('{wdata, wstrb, wlast});
      drain_write_beats();

      // read data
      if (rvalid && rready) begin
        position = read_position(current_read);
        reads[position].beat++;
        if (reads[position].beat == reads[position].beats) reads.delete(position);
        current_read = -1;
      end
      if (!rvalid || rready) begin
        rvalid <= 0;
        if (!chance(valid_gap_permille)) current_read = pick_read();
        if (current_read >= 0) begin
          position = read_position(current_read);
          rvalid <= 1;
          rid <= reads[position].id;
          rresp <= reads[position].resp[reads[position].beat];
          rlast <= reads[position].beat == reads[position].beats - 1;
          rdata <= beat_data(reads[position].addr + reads[position].beat * BEAT_BYTES);
        end
      end

      // write responses
      if (bvalid && bready) begin
        responses.delete(response_position(current_response));
        current_response = -1;
        last_b_cycle = cycle;
      end
      if (!bvalid || bready) begin
        bvalid <= 0;
        if (!chance(valid_gap_permille)) current_response = pick_response();
        if (current_response >= 0) begin
          position = response_position(current_response);
          bvalid <= 1;
          bid <= responses[position].id;
          bresp <= responses[position].resp;
        end
      end

      arready <= !chance(ready_permille);
      awready <= !stall_writes && !chance(ready_permille);
      wready <= !stall_writes && !chance(ready_permille) && write_beats.size() < WRITE_BUFFER_BEATS;
    end
  end

endmodule
