// Unit testbench of qh_tpt against a reference translation over a host-memory model
module tb_qh_tpt;
  import qh_pkg::*;

  localparam longint unsigned REGION_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned PLIST_BASE = 64'h0000_0002_0000_0000;
  localparam int unsigned N_TABLE = 96;
  localparam int unsigned TAGS = 16;
  localparam int unsigned PORTS = 2;
  localparam int unsigned RANDOM_REQUESTS = 24000;
  localparam longint unsigned WATCHDOG = 600000;
  localparam longint unsigned REQUEST_TIMEOUT = 4000;
  localparam int unsigned STREAM_INDEX = 5000;
  localparam int unsigned WARM_INDEX = 5001;
  localparam int unsigned COLD_INDEX = 5002;
  localparam int unsigned HIT_LATENCY = 5;
  localparam int unsigned LONG_INDEX = 5003;
  localparam int unsigned ALIGN_INDEX = 5004;
  localparam int unsigned RIGHTS_INDEX = 5005;
  localparam longint unsigned LONG_MAX = (64'h1 << RSP_LEN_W) - 1;

  typedef struct packed {
    logic [KEY_W-1:0]     key;
    logic [PD_W-1:0]      pd;
    logic [4:0] access;
    logic [ROFF_W-1:0]    offset;
    logic [PLEN_W-1:0]    len;
    logic                 check_only;
    logic [RSP_LEN_W-1:0] long_len;
    logic                 align8;
  } req_t;

  typedef struct packed {
    qh_tpt_status_e    status;
    logic [AXI_AW-1:0] paddr;
    logic [PLEN_W-1:0] seg_len;
  } result_t;

  // A directed request may carry the status the specification gives for it
  typedef struct {
    req_t           req;
    int             id;
    bit             has_want;
    qh_tpt_status_e want;
  } script_t;

  typedef struct {
    longint unsigned line;
    logic [511:0]    data;
    logic [7:0]      tag;
    longint unsigned due;
  } read_t;

  typedef struct {
    int              id;
    longint unsigned latency;
    longint unsigned done_at;
  } log_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  qh_cfg_t cfg;
  qh_events_t ev;

  qh_tpt_if port_if[PORTS] ();
  qh_axi_rd_if rd_if ();

  qh_tpt u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .flush (flush),
      .tx_req(port_if[0]),
      .rx_req(port_if[1]),
      .rd    (rd_if),
      .ev    (ev)
  );

  always #1 clk = ~clk;

  // Host memory in 64-byte lines
  logic [511:0] mem[longint unsigned];
  logic [511:0] mem_old[longint unsigned];
  bit poison[longint unsigned];
  int unsigned slow[longint unsigned];

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned ar_count = 0;
  int unsigned tlb_miss_count = 0;
  int unsigned lat_min = 4;
  int unsigned lat_max = 80;

  // Table of regions the random traffic uses
  int unsigned table_index[N_TABLE];
  int unsigned table_pages[N_TABLE];

  // Requests in flight per port and tag
  bit busy[PORTS][TAGS];
  result_t expected[PORTS][TAGS];
  req_t sent[PORTS][TAGS];
  int sent_id[PORTS][TAGS];
  bit sent_has_want[PORTS][TAGS];
  qh_tpt_status_e sent_want[PORTS][TAGS];
  longint unsigned accepted_at[PORTS][TAGS];
  script_t script[PORTS][$];
  log_t done_log[$];
  bit traffic_on = 1'b0;
  int unsigned issued = 0;
  int unsigned answered = 0;
  int unsigned rate = 60;
  int unsigned status_seen[8];
  int unsigned split_seen = 0;
  int unsigned empty_seen = 0;
  int unsigned check_only_seen[8];
  int unsigned align8_seen[8];
  int unsigned right_ok_seen[5];
  int unsigned right_fail_seen[5];
  longint unsigned max_latency = 0;
  longint unsigned flush_cycle = 0;
  longint unsigned change_flush = 0;

  // Request being offered on each port
  bit offered[PORTS];
  result_t offered_exp[PORTS];
  req_t offered_req[PORTS];
  int offered_id[PORTS];
  bit offered_has_want[PORTS];
  qh_tpt_status_e offered_want[PORTS];
  logic [3:0] offered_tag[PORTS];

  // Per-port stream state so that runs of requests hit the TLB
  int unsigned stream_slot[PORTS];
  longint unsigned stream_next[PORTS];
  bit stream_on[PORTS];

  function automatic logic [511:0] mem_line(longint unsigned line);
    if (mem.exists(line)) return mem[line];
    return '0;
  endfunction

  // Memory as it was before the last table change in mid-traffic
  function automatic logic [511:0] mem_line_before(longint unsigned line, bit from_old);
    if (!from_old) return mem_line(line);
    if (mem_old.exists(line)) return mem_old[line];
    return '0;
  endfunction

  function automatic void mem_write(longint unsigned addr, logic [255:0] data, int nbytes);
    for (int i = 0; i < nbytes; i++) begin
      longint unsigned a = addr + longint'(i);
      logic [511:0] l = mem_line(a >> 6);
      l[9'((a&63)*8)+:8] = data[i*8+:8];
      mem[a>>6] = l;
    end
  endfunction

  function automatic logic [63:0] mem_read64(longint unsigned addr, bit from_old = 1'b0);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) begin
      longint unsigned a = addr + longint'(i);
      logic [511:0] l = mem_line_before(a >> 6, from_old);
      value[i*8+:8] = l[9'((a&63)*8)+:8];
    end
    return value;
  endfunction

  function automatic qh_region_t region_read(int unsigned index, bit from_old = 1'b0);
    logic [255:0] raw;
    longint unsigned addr = REGION_BASE + longint'(index) * 32;
    for (int i = 0; i < 4; i++) raw[i*64+:64] = mem_read64(addr + longint'(i) * 8, from_old);
    return qh_region_t'(raw);
  endfunction

  function automatic void region_write(int unsigned index, qh_region_t region);
    mem_write(REGION_BASE + longint'(index) * 32, 256'(region), 32);
  endfunction

  function automatic longint unsigned plist_of(int unsigned index);
    return PLIST_BASE + longint'(index) * 64'h1000;
  endfunction

  // Fill a page list of pages entries, rounded up to whole lines
  function automatic void plist_fill(longint unsigned base, int unsigned pages);
    int unsigned entries = ((pages + 7) / 8) * 8;
    for (int unsigned p = 0; p < entries; p++) begin
      logic [63:0] entry = {$urandom, $urandom};
      mem_write(base + longint'(p) * 8, 256'(entry), 8);
    end
  endfunction

  function automatic qh_region_t region_random(int unsigned index, int unsigned pages);
    qh_region_t region = '0;
    longint unsigned span;
    region.valid = ($urandom_range(0, 19) != 0);
    region.key_tag = KEY_TAG_W'($urandom);
    region.pd = PD_W'($urandom_range(1, 3));
    region.access = ($urandom_range(0, 2) == 0) ? 5'($urandom) : 5'h1f;
    region.fbo = 12'($urandom_range(0, 4095));
    span = longint'(pages) * 4096 - longint'(region.fbo);
    region.length = ROFF_W'(span - longint'($urandom_range(0, (span > 4095) ? 4095 : int'(span))));
    region.page_list = plist_of(index);
    if ($urandom_range(0, 4) == 0) region.page_list[5:0] = 6'($urandom_range(1, 63));
    return region;
  endfunction

  // Reference translation, written from the rules of the specification
  // The region entry and the page-list entry can each be taken from before the last change
  function automatic result_t reference(req_t req, bit region_before = 1'b0,
                                        bit plist_before = 1'b0);
    result_t result = '0;
    qh_key_t key = qh_key_t'(req.key);
    longint unsigned region_addr = REGION_BASE + longint'(key.index) * 32;
    qh_region_t region;
    longint unsigned va;
    longint unsigned entry_addr;
    longint unsigned room;
    logic [63:0] entry;

    if (poison.exists(region_addr >> 6)) begin
      result.status = TPT_HOST;
      return result;
    end
    region = region_read(32'(key.index), region_before);
    if (!region.valid || region.key_tag != key.tag) result.status = TPT_KEY;
    else if (region.pd != req.pd) result.status = TPT_PD;
    else if ((req.access & ~region.access) != 0) result.status = TPT_RIGHT;
    else if (longint'(req.offset) + (req.check_only ? longint'(req.long_len) : longint'(req.len))
        > longint'(region.length))
      result.status = TPT_BOUNDS;
    else if (req.align8 && ((longint'(region.fbo) + longint'(req.offset)) % 8) != 0)
      result.status = TPT_ALIGN;
    else result.status = TPT_OK;
    if (result.status != TPT_OK || req.len == 0 || req.check_only) return result;

    va = longint'(region.fbo) + longint'(req.offset);
    entry_addr = (region.page_list & ~64'h3f) + (va >> 12) * 8;
    if (poison.exists(entry_addr >> 6)) begin
      result.status = TPT_HOST;
      return result;
    end
    entry = mem_read64(entry_addr, plist_before);
    result.paddr = {entry[63:12], 12'(va)};
    room = 4096 - (va & 64'hfff);
    result.seg_len = (longint'(req.len) < room) ? req.len : PLEN_W'(room);
    return result;
  endfunction

  function automatic void table_build();
    int unsigned count = 0;
    while (count < N_TABLE) begin
      int unsigned index = $urandom_range(0, N_REGIONS - 1);
      bit taken = (index >= STREAM_INDEX - 4 && index <= RIGHTS_INDEX + 8);
      for (int unsigned k = 0; k < count; k++) if (table_index[k] == index) taken = 1'b1;
      if (!taken) begin
        table_index[count] = index;
        table_pages[count] = $urandom_range(1, 40);
        count++;
      end
    end
    for (int unsigned k = 0; k < N_TABLE; k++) begin
      int unsigned index = table_index[k];
      region_write(index, region_random(index, table_pages[k]));
      plist_fill(plist_of(index), table_pages[k]);
      if ($urandom_range(0, 49) == 0) poison[(REGION_BASE+longint'(index)*32)>>6] = 1'b1;
      if ($urandom_range(0, 19) == 0) begin
        int unsigned line = $urandom_range(0, (table_pages[k] - 1) / 8);
        poison[(plist_of(index)>>6)+longint'(line)] = 1'b1;
      end
    end
  endfunction

  // Rewrite fields of a few regions; the caller quiesces and flushes around it
  function automatic void table_modify(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned k = $urandom_range(0, N_TABLE - 1);
      qh_region_t  region = region_read(table_index[k]);
      case ($urandom_range(
          0, 3
      ))
        0: region.pd = PD_W'($urandom_range(1, 3));
        1: region.key_tag = KEY_TAG_W'($urandom);
        2: region.valid = ~region.valid;
        default: plist_fill(plist_of(table_index[k]), table_pages[k]);
      endcase
      region_write(table_index[k], region);
    end
  endfunction

  function automatic req_t request_random(int p);
    req_t req;
    qh_key_t key;
    qh_region_t region;
    int unsigned k;
    longint unsigned length;
    longint unsigned offset;
    longint unsigned room;
    int unsigned kind;

    if (stream_on[p] && $urandom_range(0, 2) != 0) k = stream_slot[p];
    else k = $urandom_range(0, N_TABLE - 1);
    key.index = REGION_IDX_W'(table_index[k]);
    region = region_read(table_index[k]);
    key.tag = ($urandom_range(0, 9) == 0) ? KEY_TAG_W'($urandom) : region.key_tag;
    if ($urandom_range(0, 19) == 0) key.index = REGION_IDX_W'($urandom);
    req.key = key;
    req.pd = ($urandom_range(0, 11) == 0) ? PD_W'($urandom_range(0, 4)) : region.pd;
    req.access = 5'(1 << $urandom_range(0, 4));
    length = longint'(region.length);
    kind = $urandom_range(0, 9);

    if (kind < 7) begin
      if (stream_on[p] && k == stream_slot[p] && stream_next[p] <= length) offset = stream_next[p];
      else offset = {$urandom, $urandom} % (length + 1);
      if ($urandom_range(0, 3) == 0) begin
        longint unsigned va = longint'(region.fbo) + offset;
        longint unsigned near = (va | 64'hfff) - longint'($urandom_range(0, 300));
        if (near >= longint'(region.fbo) && near - longint'(region.fbo) <= length)
          offset = near - longint'(region.fbo);
      end
      room = length - offset;
      if (room > 4096) room = 4096;
      req.len = ($urandom_range(0, 15) == 0) ? '0 : PLEN_W'({$urandom, $urandom} % (room + 1));
    end else if (kind < 9) begin
      offset  = length - ((length < 300) ? length : longint'($urandom_range(0, 300)));
      req.len = PLEN_W'($urandom_range(1, 4096));
    end else begin
      offset  = {$urandom, $urandom} & ((64'h1 << ROFF_W) - 1);
      req.len = PLEN_W'($urandom_range(0, 4096));
    end
    req.offset = ROFF_W'(offset);
    req.check_only = 1'b0;
    req.long_len = '0;
    req.align8 = 1'b0;

    // Check-only and aligned requests, in the shapes qh_rx sends for reads and atomics
    kind = $urandom_range(0, 9);
    if (kind == 0) begin
      req.check_only = 1'b1;
      if (longint'(req.offset) > length) req.long_len = RSP_LEN_W'($urandom);
      else begin
        room = length - longint'(req.offset);
        case ($urandom_range(
            0, 3
        ))
          0: req.long_len = RSP_LEN_W'((room < LONG_MAX) ? room : LONG_MAX);
          1: req.long_len = RSP_LEN_W'((room < LONG_MAX) ? room + 1 : LONG_MAX);
          2:
          req.long_len = RSP_LEN_W'({$urandom, $urandom} % (((room < LONG_MAX) ? room : LONG_MAX) + 1));
          default: req.long_len = RSP_LEN_W'($urandom);
        endcase
      end
      if ($urandom_range(0, 1) == 0) req.access = ACC_REMOTE_READ;
    end else if (kind == 1) begin
      req.align8 = 1'b1;
      req.len = PLEN_W'(8);
      if ($urandom_range(0, 1) == 0 && longint'(req.offset) <= length) begin
        longint unsigned va = longint'(region.fbo) + longint'(req.offset);
        longint unsigned down = va & ~64'h7;
        if (down >= longint'(region.fbo)) req.offset = ROFF_W'(down - longint'(region.fbo));
      end
      if ($urandom_range(0, 1) == 0) req.access = ACC_REMOTE_ATOMIC;
    end
    stream_on[p]   = 1'b1;
    stream_slot[p] = k;
    stream_next[p] = offset + longint'(req.len);
    return req;
  endfunction

  function automatic int free_tag(int p);
    for (int t = 0; t < TAGS; t++) begin
      int tag = (t + int'(cycle)) % TAGS;
      if (!busy[p][tag] && !(offered[p] && offered_tag[p] == 4'(tag))) return tag;
    end
    return -1;
  endfunction

  // Host memory reads with random latency, any order across tags. Data is taken when the
  // address is accepted, so a read in flight across a table change returns the old contents.
  read_t reads[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reads.delete();
      rd_if.ar_ready <= 1'b0;
      rd_if.r_valid  <= 1'b0;
    end else begin
      int due[$];
      if (rd_if.ar_valid && rd_if.ar_ready) begin
        read_t r;
        r.line = rd_if.ar_addr >> 6;
        r.data = mem_line(r.line);
        r.tag = rd_if.ar_tag;
        r.due = cycle +
            (slow.exists(r.line) ? 64'(slow[r.line]) : 64'($urandom_range(lat_min, lat_max)));
        reads.push_back(r);
        ar_count++;
      end
      rd_if.ar_ready <= ($urandom_range(0, 9) < 7);
      rd_if.r_valid  <= 1'b0;
      due.delete();
      for (int i = 0; i < reads.size(); i++) if (reads[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        int pick;
        pick = due[$urandom_range(0, due.size()-1)];
        rd_if.r_valid <= 1'b1;
        rd_if.r_data  <= reads[pick].data;
        rd_if.r_resp  <= poison.exists(reads[pick].line) ? AXI_SLVERR : AXI_OKAY;
        rd_if.r_last  <= 1'b1;
        rd_if.r_tag   <= reads[pick].tag;
        reads.delete(pick);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ev[EV_TLB_MISS]) tlb_miss_count++;
    if (flush) flush_cycle = cycle;
  end

  // Request drivers and response checkers, one per port
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    always @(posedge clk) begin
      if (!rst_n) begin
        port_if[p].req_valid <= 1'b0;
        offered[p] = 1'b0;
        for (int t = 0; t < TAGS; t++) busy[p][t] = 1'b0;
      end else begin
        if (port_if[p].resp_valid) begin
          int t;
          result_t got;
          t = int'(port_if[p].resp_tag);
          got.status = port_if[p].resp_status;
          got.paddr = port_if[p].resp_paddr;
          got.seg_len = port_if[p].resp_seg_len;
          if (!busy[p][t]) begin
            errors++;
            $display("ERROR %0d port %0d: response for idle tag %0d", cycle, p, t);
          end else if (got != reference(
                  sent[p][t]
              ) && !(accepted_at[p][t] <= change_flush && (got == reference(
                  sent[p][t], 1'b1, 1'b1
              ) || got == reference(
                  sent[p][t], 1'b1, 1'b0
              ) || got == reference(
                  sent[p][t], 1'b0, 1'b1
              )))) begin
            errors++;
            $display("ERROR %0d port %0d tag %0d: key %h pd %0d acc %b off %h len %0d", cycle, p,
                     t, sent[p][t].key, sent[p][t].pd, sent[p][t].access, sent[p][t].offset,
                     sent[p][t].len);
            $display("      accepted %0d change flush %0d last flush %0d fresh %s %h",
                     accepted_at[p][t], change_flush, flush_cycle, reference(sent[p][t]
                     ).status.name(), reference(sent[p][t]).paddr);
            $display("      got %s %h %0d expected %s %h %0d", got.status.name(), got.paddr,
                     got.seg_len, expected[p][t].status.name(), expected[p][t].paddr,
                     expected[p][t].seg_len);
          end
          if (busy[p][t] && sent_has_want[p][t] && got.status != sent_want[p][t]) begin
            errors++;
            $display("ERROR %0d port %0d request %0d: status %s, the specification gives %s",
                     cycle, p, sent_id[p][t], got.status.name(), sent_want[p][t].name());
          end
          if (busy[p][t]) begin
            log_t entry;
            entry.id = sent_id[p][t];
            entry.latency = cycle - accepted_at[p][t];
            entry.done_at = cycle;
            done_log.push_back(entry);
            if (entry.latency > max_latency) max_latency = entry.latency;
            status_seen[got.status]++;
            if (got.status == TPT_OK && got.seg_len < sent[p][t].len) split_seen++;
            if (got.status == TPT_OK && sent[p][t].len == 0) empty_seen++;
            if (sent[p][t].check_only) check_only_seen[got.status]++;
            if (sent[p][t].align8) align8_seen[got.status]++;
            if ($onehot(sent[p][t].access) && got.status == TPT_OK)
              right_ok_seen[$clog2(sent[p][t].access)]++;
            if ($onehot(sent[p][t].access) && got.status == TPT_RIGHT)
              right_fail_seen[$clog2(sent[p][t].access)]++;
            answered++;
          end
          busy[p][t] = 1'b0;
        end

        if (port_if[p].req_valid && port_if[p].req_ready) begin
          int t;
          t = int'(offered_tag[p]);
          busy[p][t] = 1'b1;
          expected[p][t] = offered_exp[p];
          sent[p][t] = offered_req[p];
          sent_id[p][t] = offered_id[p];
          sent_has_want[p][t] = offered_has_want[p];
          sent_want[p][t] = offered_want[p];
          accepted_at[p][t] = cycle;
          offered[p] = 1'b0;
          issued++;
        end

        if (!offered[p]) begin
          int t;
          t = free_tag(p);
          port_if[p].req_valid <= 1'b0;
          if (t >= 0 && (script[p].size() > 0 || (traffic_on && $urandom_range(
                  0, 99
              ) < rate))) begin
            req_t req;
            int id;
            script_t s;
            id = -1;
            offered_has_want[p] = 1'b0;
            offered_want[p] = TPT_OK;
            if (script[p].size() > 0) begin
              s = script[p].pop_front();
              req = s.req;
              id = s.id;
              offered_has_want[p] = s.has_want;
              offered_want[p] = s.want;
            end else begin
              req = request_random(p);
            end
            offered[p] = 1'b1;
            offered_req[p] = req;
            offered_id[p] = id;
            offered_tag[p] = 4'(t);
            offered_exp[p] = reference(req);
            port_if[p].req_valid <= 1'b1;
            port_if[p].req_tag <= 4'(t);
            port_if[p].req_key <= req.key;
            port_if[p].req_pd <= req.pd;
            port_if[p].req_access <= req.access;
            port_if[p].req_offset <= req.offset;
            port_if[p].req_len <= req.len;
            port_if[p].req_check_only <= req.check_only;
            port_if[p].req_long_len <= req.long_len;
            port_if[p].req_align8 <= req.align8;
          end
        end

        for (int t = 0; t < TAGS; t++) begin
          if (busy[p][t] && cycle - accepted_at[p][t] > REQUEST_TIMEOUT) begin
            $display("ERROR %0d port %0d tag %0d: no response", cycle, p, t);
            for (int k = 0; k < 8; k++)
            $display(
                "slot %0d %s fwd %b walk %0d chk %b tag %0d",
                k,
                u_dut.slot_state[k].name(),
                u_dut.slot_op[k].fwd,
                u_dut.slot_op[k].walk,
                u_dut.slot_op[k].checked,
                u_dut.slot_op[k].tag
            );
            for (int k = 0; k < 4; k++)
            $display(
                "walk %0d %s stale %b ref %b kind %0d",
                k,
                u_dut.walk_state[k].name(),
                u_dut.walk_stale[k],
                u_dut.walk_ref[k],
                u_dut.walk_kind[k]
            );
            $display("ar %b %b reads %0d", rd_if.ar_valid, rd_if.ar_ready, reads.size());
            foreach (reads[i])
            $display("read line %h tag %0d due %0d", reads[i].line, reads[i].tag, reads[i].due);
            $fatal(1, "request timeout");
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic int outstanding();
    int n = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (offered[p] || script[p].size() > 0) n++;
      for (int t = 0; t < TAGS; t++) if (busy[p][t]) n++;
    end
    return n;
  endfunction

  task automatic quiesce();
    traffic_on = 1'b0;
    while (outstanding() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  function automatic void push(int p, int id, int unsigned index, longint unsigned offset,
                               int unsigned len);
    script_t s;
    qh_region_t region = region_read(index);
    qh_key_t key;
    key.index = REGION_IDX_W'(index);
    key.tag = region.key_tag;
    s.req.key = key;
    s.req.pd = region.pd;
    s.req.access = ACC_REMOTE_WRITE;
    s.req.offset = ROFF_W'(offset);
    s.req.len = PLEN_W'(len);
    s.req.check_only = 1'b0;
    s.req.long_len = '0;
    s.req.align8 = 1'b0;
    s.id = id;
    s.has_want = 1'b0;
    s.want = TPT_OK;
    script[p].push_back(s);
  endfunction

  // A directed request on a region entry with the status the specification gives for it
  function automatic void push_want(int p, int id, int unsigned index, logic [4:0] access,
                                    longint unsigned offset, int unsigned len, bit check_only,
                                    longint unsigned long_len, bit align8, qh_tpt_status_e want);
    script_t s;
    qh_region_t region = region_read(index);
    qh_key_t key;
    key.index = REGION_IDX_W'(index);
    key.tag = region.key_tag;
    s.req.key = key;
    s.req.pd = region.pd;
    s.req.access = access;
    s.req.offset = ROFF_W'(offset);
    s.req.len = PLEN_W'(len);
    s.req.check_only = check_only;
    s.req.long_len = RSP_LEN_W'(long_len);
    s.req.align8 = align8;
    s.id = id;
    s.has_want = 1'b1;
    s.want = want;
    script[p].push_back(s);
  endfunction

  function automatic void region_plain(int unsigned index);
    qh_region_t region = '0;
    region.valid = 1'b1;
    region.key_tag = KEY_TAG_W'($urandom);
    region.pd = 16'd7;
    region.access = 5'h1f;
    region.length = 48'h1_0000;
    region.page_list = plist_of(index);
    region_write(index, region);
    plist_fill(plist_of(index), 16);
  endfunction

  function automatic int unsigned answered_other(int unsigned seen[8]);
    int unsigned n = 0;
    for (int s = 0; s < 8; s++)
    if (s != int'(TPT_OK) && s != int'(TPT_BOUNDS) && s != int'(TPT_ALIGN)) n += seen[s];
    return n;
  endfunction

  function automatic log_t find_log(int id);
    foreach (done_log[i]) if (done_log[i].id == id) return done_log[i];
    $fatal(1, "no result for request %0d", id);
  endfunction

  // A 64 KB stream in 4 KB requests reads one region entry and two page-list lines
  task automatic test_stream();
    int unsigned reads_before;
    int unsigned misses_before;
    quiesce();
    region_plain(STREAM_INDEX);
    pulse_flush();
    reads_before  = ar_count;
    misses_before = tlb_miss_count;
    for (int i = 0; i < 16; i++) push(0, 1000 + i, STREAM_INDEX, longint'(i) * 4096, 4096);
    quiesce();
    if (ar_count - reads_before != 3 || tlb_miss_count - misses_before != 2) begin
      errors++;
      $display("ERROR stream: %0d table reads and %0d TLB misses, expected 3 and 2",
               ar_count - reads_before, tlb_miss_count - misses_before);
    end else begin
      $display("stream: 64 KB in 3 table reads");
    end
  endtask

  // A hit is answered while a walk of another request is slow
  task automatic test_hit_under_miss();
    log_t hit;
    log_t miss;
    quiesce();
    region_plain(WARM_INDEX);
    region_plain(COLD_INDEX);
    pulse_flush();
    push(0, 2000, WARM_INDEX, 0, 64);
    push(1, 2001, COLD_INDEX, 0, 64);
    quiesce();
    slow[(plist_of(COLD_INDEX)>>6)+1] = 300;
    push(1, 2002, COLD_INDEX, 8 * 4096, 128);
    repeat (30) @(posedge clk);
    push(0, 2003, WARM_INDEX, 3 * 4096 + 100, 256);
    quiesce();
    slow.delete();
    hit  = find_log(2003);
    miss = find_log(2002);
    if (hit.latency != 64'(HIT_LATENCY) || hit.done_at >= miss.done_at) begin
      errors++;
      $display("ERROR hit under miss: hit latency %0d at %0d, miss done at %0d", hit.latency,
               hit.done_at, miss.done_at);
    end else begin
      $display("hit under miss: hit in %0d cycles, miss in %0d", hit.latency, miss.latency);
    end
  endtask

  // Check-only requests over a 16 MB region: bounds over the whole length, one table read and no
  // page list, which is poisoned here so that a read of it would show as a host error
  task automatic test_check_only();
    qh_region_t region = '0;
    int unsigned reads_before;
    log_t hit;
    quiesce();
    region.valid = 1'b1;
    region.key_tag = KEY_TAG_W'($urandom);
    region.pd = 16'd9;
    region.access = ACC_REMOTE_READ | ACC_LOCAL_WRITE;
    region.fbo = 12'h345;
    region.length = 48'h100_0000;
    region.page_list = plist_of(LONG_INDEX);
    region_write(LONG_INDEX, region);
    for (int unsigned line = 0; line < 4096 / 8; line++)
      poison[(plist_of(LONG_INDEX)>>6)+line] = 1'b1;
    pulse_flush();
    reads_before = ar_count;
    push_want(1, 4000, LONG_INDEX, ACC_REMOTE_READ, 0, 0, 1'b1, LONG_MAX, 1'b0, TPT_OK);
    quiesce();
    if (ar_count - reads_before != 1) begin
      errors++;
      $display("ERROR check-only: %0d table reads, expected the region entry alone",
               ar_count - reads_before);
    end
    reads_before = ar_count;
    // Offset 1 ends exactly at the last byte, offset 2 one byte past it
    push_want(1, 4001, LONG_INDEX, ACC_REMOTE_READ, 1, 0, 1'b1, LONG_MAX, 1'b0, TPT_OK);
    push_want(1, 4002, LONG_INDEX, ACC_REMOTE_READ, 2, 0, 1'b1, LONG_MAX, 1'b0, TPT_BOUNDS);
    // len is ignored, and would fail bounds if it were not
    push_want(0, 4003, LONG_INDEX, ACC_REMOTE_READ, 48'hFF_F800, 4096, 1'b1, 48'h800, 1'b0, TPT_OK);
    push_want(0, 4004, LONG_INDEX, ACC_REMOTE_READ, 48'hFF_F000, 0, 1'b1, 4097, 1'b0, TPT_BOUNDS);
    push_want(0, 4005, LONG_INDEX, ACC_REMOTE_READ, 48'h100_0000, 0, 1'b1, 0, 1'b0, TPT_OK);
    push_want(1, 4006, LONG_INDEX, ACC_REMOTE_READ, 48'h100_0000, 0, 1'b1, 1, 1'b0, TPT_BOUNDS);
    // The region lacks the remote-atomic right
    push_want(1, 4007, LONG_INDEX, ACC_REMOTE_ATOMIC, 0, 0, 1'b1, 8, 1'b0, TPT_RIGHT);
    push_want(1, 4008, LONG_INDEX, ACC_LOCAL_WRITE, 48'h80_0000, 0, 1'b1, 48'h80_0000, 1'b0,
              TPT_OK);
    quiesce();
    hit = find_log(4001);
    if (ar_count - reads_before != 0 || hit.latency != 64'(HIT_LATENCY)) begin
      errors++;
      $display("ERROR check-only: %0d table reads and a hit in %0d cycles, expected 0 and %0d",
               ar_count - reads_before, hit.latency, HIT_LATENCY);
    end else begin
      $display("check-only: 16 MB bounds in one table read, hit in %0d cycles", hit.latency);
    end
    for (int unsigned line = 0; line < 4096 / 8; line++)
      poison.delete((plist_of(LONG_INDEX) >> 6) + line);
  endtask

  // Alignment comes after bounds and before the page list, and every right is checked alone
  task automatic test_align_rights();
    qh_region_t region = '0;
    quiesce();
    region.valid = 1'b1;
    region.key_tag = KEY_TAG_W'($urandom);
    region.pd = 16'd5;
    region.access = ACC_REMOTE_ATOMIC;
    region.fbo = 12'h803;
    region.length = 48'h2000;
    region.page_list = plist_of(ALIGN_INDEX);
    region_write(ALIGN_INDEX, region);
    plist_fill(plist_of(ALIGN_INDEX), 3);
    pulse_flush();
    // fbo + 5 = 0x808 is aligned, fbo + 4 is not
    push_want(0, 5000, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 5, 8, 1'b0, 0, 1'b1, TPT_OK);
    push_want(0, 5001, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 4, 8, 1'b0, 0, 1'b1, TPT_ALIGN);
    push_want(0, 5002, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 4, 8, 1'b0, 0, 1'b0, TPT_OK);
    push_want(1, 5007, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 1, 8, 1'b0, 0, 1'b1, TPT_ALIGN);
    push_want(0, 5003, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 48'h1FF9, 8, 1'b0, 0, 1'b1, TPT_BOUNDS);
    push_want(0, 5004, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 48'h1FF5, 8, 1'b0, 0, 1'b1, TPT_OK);
    push_want(0, 5005, ALIGN_INDEX, ACC_REMOTE_READ, 4, 8, 1'b0, 0, 1'b1, TPT_RIGHT);
    push_want(1, 5006, ALIGN_INDEX, ACC_REMOTE_ATOMIC, 48'h7FD, 8, 1'b0, 0, 1'b1, TPT_OK);
    quiesce();

    // One right per region, asked for by each of the five rights
    for (int r = 0; r < 5; r++) begin
      region = '0;
      region.valid = 1'b1;
      region.key_tag = KEY_TAG_W'($urandom);
      region.pd = 16'd6;
      region.access = 5'(1 << r);
      region.length = 48'h1000;
      region.page_list = plist_of(RIGHTS_INDEX + r);
      region_write(RIGHTS_INDEX + r, region);
      plist_fill(plist_of(RIGHTS_INDEX + r), 1);
    end
    pulse_flush();
    for (int r = 0; r < 5; r++) begin
      for (int a = 0; a < 5; a++) begin
        push_want(a % 2, 5100 + r * 8 + a, RIGHTS_INDEX + r, 5'(1 << a), 16, 64, 1'b0, 0, 1'b0,
                  (r == a) ? TPT_OK : TPT_RIGHT);
      end
    end
    quiesce();
    $display("alignment and rights: directed cases done");
  endtask

  // Random traffic with flushes, table changes and one reset, all in mid-traffic
  task automatic test_random();
    bit reset_done = 1'b0;
    int unsigned next_change = 6000;
    int unsigned changes = 0;
    traffic_on = 1'b1;
    while (issued < RANDOM_REQUESTS) begin
      @(posedge clk);
      if ($urandom_range(0, 699) == 0) pulse_flush();
      if ($urandom_range(0, 2999) == 0 && cycle > change_flush + 6000) begin
        change_flush = '1;
        mem_old = mem;
        table_modify(12);
        pulse_flush();
        change_flush = flush_cycle;
        changes++;
      end
      if ($urandom_range(0, 999) == 0) rate = $urandom_range(10, 100);
      if ($urandom_range(0, 1999) == 0) begin
        lat_min = $urandom_range(2, 100);
        lat_max = lat_min + $urandom_range(0, 300);
      end
      if (issued > next_change) begin
        quiesce();
        table_modify(12);
        pulse_flush();
        traffic_on = 1'b1;
        next_change += 6000;
      end
      if (!reset_done && issued > RANDOM_REQUESTS / 2) begin
        reset_done = 1'b1;
        @(negedge clk);
        rst_n = 1'b0;
        repeat (4) @(negedge clk);
        push(1, 3000, table_index[0], 0, 16);
        rst_n = 1'b1;
        $display("reset in mid-traffic at cycle %0d", cycle);
      end
    end
    quiesce();
    void'(find_log(3000));
    $display("table changed %0d times in mid-traffic", changes);
    if (changes == 0) begin
      errors++;
      $display("ERROR no table change in mid-traffic");
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    if (!$value$plusargs("seed=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    cfg = '0;
    cfg.region_base = REGION_BASE;
    table_build();
    for (int p = 0; p < PORTS; p++) begin
      stream_on[p] = 1'b0;
      offered[p]   = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_stream();
    test_hit_under_miss();
    test_check_only();
    test_align_rights();
    test_random();

    $display("longest request %0d cycles", max_latency);
    $display(
        "answered %0d: ok %0d key %0d bounds %0d right %0d pd %0d host %0d align %0d, split %0d, empty %0d",
        answered, status_seen[TPT_OK], status_seen[TPT_KEY], status_seen[TPT_BOUNDS],
        status_seen[TPT_RIGHT], status_seen[TPT_PD], status_seen[TPT_HOST], status_seen[TPT_ALIGN],
        split_seen, empty_seen);
    $display("check-only: ok %0d bounds %0d other %0d, aligned: ok %0d align %0d other %0d",
             check_only_seen[TPT_OK], check_only_seen[TPT_BOUNDS], answered_other(check_only_seen),
             align8_seen[TPT_OK], align8_seen[TPT_ALIGN], answered_other(align8_seen));
    if (check_only_seen[TPT_OK] == 0 || check_only_seen[TPT_BOUNDS] == 0 ||
        align8_seen[TPT_OK] == 0 || align8_seen[TPT_ALIGN] == 0) begin
      errors++;
      $display("ERROR check-only or aligned outcome never seen");
    end
    for (int r = 0; r < 5; r++) begin
      if (right_ok_seen[r] == 0 || right_fail_seen[r] == 0) begin
        errors++;
        $display("ERROR right %0d: %0d passed and %0d refused", r, right_ok_seen[r],
                 right_fail_seen[r]);
      end
    end
    for (int s = int'(TPT_OK); s <= int'(TPT_ALIGN); s++) begin
      if (status_seen[s] == 0) begin
        errors++;
        $display("ERROR status %0d never seen", s);
      end
    end
    if (split_seen == 0 || empty_seen == 0) begin
      errors++;
      $display("ERROR page-crossing or empty request never seen");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
