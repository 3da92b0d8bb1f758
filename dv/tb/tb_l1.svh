typedef enum int {
  LineAbsent   = 0,
  LineReadable = 1,
  LineWritable = 2
} line_state_e;

typedef struct {
  bit              busy;
  longint unsigned line;
  miss_kind_e      kind;
  thread_t         thread;
  longint          due;
} tb_mshr_t;

typedef struct {
  longint          cycle;
  int              mshr;
  longint unsigned line;
  miss_kind_e      kind;
  thread_t         thread;
} tb_miss_log_t;

typedef struct {
  longint          cycle;
  thread_t         thread;
  longint unsigned line;
  bit [LineBytes-1:0] mask;
  bit              done;
} tb_write_log_t;

typedef struct {
  longint          cycle;
  int              pipe;
  thread_t         thread;
  longint unsigned pa;
  bit              answered;  // the answer comes a cycle after the read
  cache_status_e   status;
} tb_read_log_t;

typedef struct {
  longint          cycle;
  longint unsigned line;
  inval_kind_e     kind;
} tb_inval_log_t;

// A notice a test places, optionally with another hart's 8-byte store behind it.
typedef struct {
  longint          due;
  longint unsigned line;
  inval_kind_e     kind;
  bit              write;
  longint unsigned pa;
  longint unsigned value;
} tb_notice_t;

// L1 data cache of one LSU: line state, its own copy of line data, the read,
// write, miss and invalidation ports. Every answer is for the previous cycle.
class tb_l1;
  int id;
  tb_memory memory;
  tb_core core;
  line_state_e state[longint unsigned];
  bit [LineW-1:0] copy[longint unsigned];
  int page_thread[longint unsigned];  // PA page to owning thread, -1 shared by every thread
  bit store_only[longint unsigned];  // lines no load reads, so every miss on them is a write miss
  bit shared_page[longint unsigned];  // PA pages both threads map
  int line_ways[longint unsigned];  // thread whose half of the ways holds the line
  int line_filler[longint unsigned];  // thread whose miss brought the line in
  bit was_strict;  // slot_o.strict of the last cycle
  int strict_drops;  // lines dropped as strict mode took effect

  // requests of the last cycle
  bit read_valid[LoadPipes];
  cache_rd_req_t read_req[LoadPipes];
  bit read_strict[LoadPipes];
  localparam int BusyRunMax = 2;  // busy answers in a row to reads of one thread's word
  bit write_valid;
  cache_wr_req_t write_req;
  bit write_ok;
  int fill_index;  // fill done presented last cycle, -1 for none
  bit inval_taken;

  tb_mshr_t mshr[MshrEntries];
  longint unsigned notices[$];  // L2 invalidations from other L1s, not yet presented
  tb_notice_t directed[$];  // test notices, ahead of the others from their due cycle
  tb_notice_t parked[NumThreads];  // strict mode: a notice not taken, due again in its thread's slot
  bit parked_valid[NumThreads];
  bit inval_write;  // the presented notice carries a write of another hart
  longint unsigned inval_pa;
  longint unsigned inval_value;
  longint last_own_fill = -100;
  longint last_fill = -100;  // any kind, since a CSB write miss can wait on a read fill
  longint last_busy = -100;  // last read answered busy
  int busy_run[longint unsigned];  // busy answers in a row, per thread and word
  int busy_seen[longint unsigned];  // the same, counted by the rule check from the answers
  bit busy_next[longint unsigned];  // per thread and word, the next read is answered busy (tests only)
  longint atomic_read_cycle[NumThreads] = '{default: -100};  // last need-writable read
  line_addr_t atomic_read_line[NumThreads];
  bit strict_mode;
  bit refuse[NumThreads];  // strict mode: miss requests in the thread's slots are refused
  bit miss_held;  // strict mode: a request not taken, due again in its owner's next slot
  miss_req_t miss_held_req;
  longint miss_held_cycle;
  longint fill_not_before[longint unsigned];  // per line, no fill done before this cycle (tests only)
  longint thread_fill_not_before[NumThreads][longint unsigned];  // the same for one thread's fills
  bit miss_last_valid;
  thread_t miss_last_thread;
  longint unsigned last_own_line;
  bit own_retried;  // the line of the last ownership fill was written since
  slot_t slot;  // slot_o of this cycle, taken before drive

  // NOTICE IN THE FILL CYCLE
  int fill_notice;  // per mille of shared-mode fill cycles that also present a notice of the filled line
  bit fill_notice_write;  // that notice carries another hart's write to a word of the line
  int fill_notices;
  tb_miss_log_t fill_notice_log[$];  // cycle and line of each such notice

  // port values
  cache_rd_resp_t rd_resp[LoadPipes];
  write_status_e wr_resp;
  logic miss_ready;
  logic fill_valid;
  mshr_idx_t fill_mshr;
  logic inval_valid;
  inval_t inval;

  // logs for directed tests
  tb_miss_log_t miss_log[$];
  tb_miss_log_t fill_log[$];
  tb_write_log_t write_log[$];
  tb_read_log_t read_log[$];
  tb_inval_log_t inval_log[$];
  bit keep_read_log;
  int read_log_last[LoadPipes];  // entry of each pipe's read of the last cycle, or -1
  int reads;
  int read_misses;
  int fills;
  int late_fills;  // fill done presented after its due cycle
  int bank_clashes;  // reads answered busy for the write or fill of their cycle
  int fill_reads_spared;  // shared-mode reads on a fill's bank that bank_conflict left alone
  int write_reads_spared;  // shared-mode reads on the other thread's write bank left alone
  int invalidations;
  int remote_writes;

  function new(int id, tb_memory memory);
    this.id = id;
    this.memory = memory;
    fill_index = -1;
    memory.attach(this);
  endfunction

  function line_state_e line_state(longint unsigned line);
    if (state.exists(line)) return state[line];
    return LineAbsent;
  endfunction

  function void set_line(longint unsigned line, line_state_e value);
    if (value == LineAbsent) begin
      state.delete(line);
      copy.delete(line);
      line_ways.delete(line);
      line_filler.delete(line);
    end else begin
      if (!state.exists(line)) begin
        copy[line] = memory.read_line(line);
        line_ways[line] = line_thread(line) < 0 ? 0 : line_thread(line);
        line_filler[line] = line_ways[line];
      end
      state[line] = value;
    end
  endfunction

  function int ways_of(longint unsigned line);
    if (line_ways.exists(line)) return line_ways[line];
    return line_thread(line) < 0 ? 0 : line_thread(line);
  endfunction

  // Strict mode: a thread looks up only its own half of the ways.
  function bit visible(longint unsigned line, thread_t thread, bit strict);
    return !strict || ways_of(line) == int'(thread);
  endfunction

  // Shared-mode fills take a half by address, as a replacement that ignores the thread would.
  function int shared_half(longint unsigned line);
    return int'((line ^ (line >> 6)) & 1);
  endfunction

  // As strict mode takes effect, every line outside the half of the thread that brought it in goes.
  function void drop_foreign_lines();
    longint unsigned foreign[$];
    foreach (state[line]) if (line_ways[line] != line_filler[line]) foreign.push_back(line);
    foreach (foreign[index]) set_line(foreign[index], LineAbsent);
    strict_drops += foreign.size();
    if (verbose > 0) note($sformatf("strict mode: %0d lines outside their thread's ways dropped", foreign.size()));
  endfunction

  function void l2_invalidate(longint unsigned line);
    if (line_state(line) != LineAbsent && !(line inside {notices})) notices.push_back(line);
  endfunction

  function bit pa_owned(longint unsigned pa, thread_t thread);
    longint unsigned page;
    page = pa >> PageBits;
    if (shared_page.exists(page)) return 1;
    return page_thread.exists(page) && (page_thread[page] < 0 || page_thread[page] == int'(thread));
  endfunction

  // Ways are split by thread, and a line sits in the ways of the thread whose page holds it.
  function int line_thread(longint unsigned line);
    longint unsigned page;
    page = line >> (PageBits - LineOffW);
    return page_thread.exists(page) ? page_thread[page] : -1;
  endfunction

  // A fill writes every bank of the array, a line write the banks of its mask.
  function bit write_on_bank(int pipe);
    int bank;
    bank = int'((read_req[pipe].pa >> WordOffW) & (Banks - 1));
    return write_valid && write_req.mask[bank*WordBytes+:WordBytes] != 0;
  endfunction

  // In shared mode a line write clashes only with reads of its own thread.
  function bit bank_taken(int pipe);
    if (fill_index >= 0) return 1;
    if (!read_strict[pipe] && write_req.thread != read_req[pipe].thread) return 0;
    return write_on_bank(pipe);
  endfunction

  // Strict mode: a notice goes out only in slots of the thread whose ways hold its line.
  function bit notice_in_slot(longint unsigned line);
    return !slot.strict || ways_of(line) == int'(slot.owner);
  endfunction

  function void present_notice(tb_notice_t notice);
    inval_valid = 1;
    inval.line = line_addr_t'(notice.line);
    inval.kind = notice.kind;
    inval_write = notice.write;
    inval_pa = notice.pa;
    inval_value = notice.value;
  endfunction

  function bit fill_blocked(longint unsigned line);
    return inval_valid && inval.line == line_addr_t'(line);
  endfunction

  // BUSY RULES
  // In shared mode a fill never makes a read busy and a write makes busy only reads of
  // the writing thread. No read of a thread's word is answered busy more than BusyRunMax
  // times in a row.
  function longint unsigned busy_key(int pipe);
    return {63'(read_req[pipe].pa >> WordOffW), 1'(read_req[pipe].thread)};
  endfunction

  function bit busy_allowed(int pipe);
    if (fill_index >= 0 && !read_strict[pipe]) return 0;
    return !busy_run.exists(busy_key(pipe)) || busy_run[busy_key(pipe)] < BusyRunMax;
  endfunction

  function void answer_busy(int thread, longint unsigned pa);
    busy_next[{63'(pa >> WordOffW), 1'(thread)}] = 1;
  endfunction

  function void count_busy(int pipe);
    if (rd_resp[pipe].status == CacheBusy) begin
      busy_run[busy_key(pipe)] = busy_run.exists(busy_key(pipe)) ? busy_run[busy_key(pipe)] + 1 : 1;
    end else begin
      busy_run.delete(busy_key(pipe));
    end
  endfunction

  // Checks the answers of the last cycle's reads against the rules, apart from the choice above
  function void check_busy(int pipe, bit fill_in_cycle);
    longint unsigned key;
    key = {63'(read_req[pipe].pa >> WordOffW), 1'(read_req[pipe].thread)};
    if (rd_resp[pipe].status != CacheBusy) begin
      busy_seen.delete(key);
      return;
    end
    if (fill_in_cycle && !read_strict[pipe]) begin
      fail($sformatf("cache read port %0d: shared-mode read of PA %h answered busy in a fill cycle", pipe,
                     read_req[pipe].pa));
    end

    // The random busy answers stand for conflicts the model does not track, so the writer
    // check is made only with them off.
    if (knobs.read_busy == 0 && !read_strict[pipe] &&
        !(write_on_bank(pipe) && write_req.thread == read_req[pipe].thread)) begin
      fail($sformatf("cache read port %0d: thread %0d's shared-mode read of PA %h answered busy without a write of its thread on its bank",
                     pipe, read_req[pipe].thread, read_req[pipe].pa));
    end
    busy_seen[key] = busy_seen.exists(key) ? busy_seen[key] + 1 : 1;
    if (busy_seen[key] > BusyRunMax) begin
      fail($sformatf("cache read port %0d: thread %0d's read of PA %h answered busy %0d times in a row", pipe,
                     read_req[pipe].thread, read_req[pipe].pa, busy_seen[key]));
    end
  endfunction

  // DRIVE
  function void drive();
    if (slot.strict && !was_strict) drop_foreign_lines();
    if (slot.strict != was_strict) for (int thread = 0; thread < NumThreads; thread++) core.reservation_clear_all(thread);
    was_strict = slot.strict;

    // reads of the last cycle see the state before its write and fill
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      rd_resp[pipe].data = xdata_t'(rng.next());
      rd_resp[pipe].writable = 1'(rng.range(0, 1));
      rd_resp[pipe].status = cache_status_e'(rng.range(0, 2));
      if (!read_valid[pipe]) continue;
      begin
        longint unsigned line;
        line_state_e current;
        line = read_req[pipe].pa >> LineOffW;
        current = visible(line, read_req[pipe].thread, read_strict[pipe]) ? line_state(line) : LineAbsent;
        reads++;
        if (busy_allowed(pipe) && busy_next.exists(busy_key(pipe))) begin
          rd_resp[pipe].status = CacheBusy;
          last_busy = cycle;
          busy_next.delete(busy_key(pipe));
        end else if (busy_allowed(pipe) && rng.chance(knobs.read_busy)) begin
          rd_resp[pipe].status = CacheBusy;
          last_busy = cycle;
        end else if (busy_allowed(pipe) && knobs.bank_conflict != 0 && bank_taken(pipe)) begin
          rd_resp[pipe].status = CacheBusy;
          last_busy = cycle;
          bank_clashes++;
        end else if (current == LineAbsent ||
                     (read_req[pipe].need_writable && current != LineWritable)) begin
          rd_resp[pipe].status = CacheMiss;
          read_misses++;
        end else begin
          int word;
          word = int'((read_req[pipe].pa >> WordOffW) & (Banks - 1));
          rd_resp[pipe].status = CacheHit;
          rd_resp[pipe].writable = current == LineWritable;
          rd_resp[pipe].data = copy[line][64*word+:64];
          core.reservation_read(int'(read_req[pipe].thread), read_req[pipe].pa, read_req[pipe].need_writable, cycle - 1);
        end
        if (knobs.bank_conflict != 0 && !read_strict[pipe] && fill_index >= 0
            && rd_resp[pipe].status != CacheBusy) begin
          fill_reads_spared++;
        end
        if (knobs.bank_conflict != 0 && !read_strict[pipe] && write_on_bank(pipe)
            && write_req.thread != read_req[pipe].thread && rd_resp[pipe].status != CacheBusy) begin
          write_reads_spared++;
        end
        count_busy(pipe);
        check_busy(pipe, fill_index >= 0);
        if (read_log_last[pipe] >= 0) begin
          read_log[read_log_last[pipe]].answered = 1;
          read_log[read_log_last[pipe]].status = rd_resp[pipe].status;
        end
      end
    end

    // write of the last cycle
    wr_resp = write_status_e'(rng.range(0, 1));
    if (write_valid) begin
      wr_resp = write_ok ? WriteDone : WriteNotWritable;
      if (write_ok) begin
        bit [LineW-1:0] merged;
        merged = copy[write_req.line];
        for (int index = 0; index < LineBytes; index++) begin
          if (write_req.mask[index]) merged[8*index+:8] = write_req.data[8*index+:8];
        end
        copy[write_req.line] = merged;
        memory.write_line(write_req.line, write_req.data, write_req.mask);
      end
    end

    // fill done of the last cycle, visible from now
    if (fill_index >= 0) begin
      longint unsigned line;
      line = mshr[fill_index].line;
      apply_fill(line, mshr[fill_index].kind, mshr[fill_index].thread);
      mshr[fill_index].busy = 0;
      fill_index = -1;
    end

    // invalidation accepted last cycle, gone from now
    if (inval_taken) begin
      set_line(inval.line, LineAbsent);
      if (inval_write) remote_write(inval_pa, inval_value);
      inval_taken = 0;
      inval_valid = 0;
      inval_write = 0;
    end

    // fill done for the oldest due request, in strict mode only in its thread's slot
    fill_valid = 0;
    fill_mshr = mshr_idx_t'(rng.range(0, MshrEntries - 1));
    begin
      int pick;
      pick = -1;
      for (int index = 0; index < MshrEntries; index++) begin
        if (mshr[index].busy && mshr[index].due <= cycle && !fill_blocked(mshr[index].line) &&
            memory.fill_allowed(this, index) && (!slot.strict || mshr[index].thread == slot.owner) &&
            !(fill_not_before.exists(mshr[index].line) && cycle < fill_not_before[mshr[index].line]) &&
            !(thread_fill_not_before[mshr[index].thread].exists(mshr[index].line) &&
              cycle < thread_fill_not_before[mshr[index].thread][mshr[index].line]) &&
            (pick < 0 || mshr[index].due < mshr[pick].due)) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        fill_valid = 1;
        fill_mshr = mshr_idx_t'(pick);
        fill_index = pick;
        fills++;
        if (mshr[pick].due < cycle) late_fills++;
        if (verbose > 0) note($sformatf("fill MSHR %0d line %h %0s", pick, mshr[pick].line << LineOffW,
                                        mshr[pick].kind == MissOwn ? "own" : "read"));
        begin
          tb_miss_log_t entry;
          entry.cycle = cycle;
          entry.mshr = pick;
          entry.line = mshr[pick].line;
          entry.kind = mshr[pick].kind;
          entry.thread = mshr[pick].thread;
          fill_log.push_back(entry);
        end
        last_fill = cycle;
        if (mshr[pick].kind == MissOwn) begin
          last_own_fill = cycle;
          last_own_line = mshr[pick].line;
          own_retried = 0;
        end
      end
    end

    miss_ready = rng.chance(knobs.miss_ready) && !(slot.strict && refuse[slot.owner]);

    // NOTICE IN THE FILL CYCLE
    // The notice goes out with the fill done, before ready is seen, as a cache may do when
    // the L2 takes the line back at once. The knob is tested first so that runs without it
    // draw the same random numbers as before.
    if (fill_notice != 0 && fill_index >= 0 && !slot.strict && !inval_valid && rng.chance(fill_notice)) begin
      tb_notice_t notice;
      tb_miss_log_t entry;
      notice.due = cycle;
      notice.line = mshr[fill_index].line;
      notice.kind = InvalL2;
      notice.write = fill_notice_write;
      notice.pa = (notice.line << LineOffW) + longint'(rng.range(0, Banks - 1) * WordBytes);
      notice.value = 0;
      if (notice.write) begin
        do notice.value = rng.next(); while (notice.value == memory.get_dword(notice.pa));
      end
      present_notice(notice);
      fill_notices++;
      entry.cycle = cycle;
      entry.mshr = fill_index;
      entry.line = notice.line;
      entry.kind = mshr[fill_index].kind;
      entry.thread = mshr[fill_index].thread;
      fill_notice_log.push_back(entry);
    end

    // STRICT-MODE NOTICE SLOTS
    // A notice not taken by the end of its slot is withdrawn, so that it never holds
    // the port in the other thread's slots. The notice_any_slot knob keeps it presented,
    // as a cache that breaks this rule would, so that the ownership hold past the fill
    // cycle is exercised.
    if (inval_valid && !knobs.notice_any_slot && !notice_in_slot(inval.line)) begin
      int thread;
      thread = ways_of(inval.line);
      parked[thread] = '{cycle, longint'(inval.line), inval.kind, inval_write, inval_pa, inval_value};
      parked_valid[thread] = 1;
      inval_valid = 0;
      inval_write = 0;
    end
    for (int thread = 0; thread < NumThreads && !inval_valid; thread++) begin
      if (parked_valid[thread] && notice_in_slot(parked[thread].line)) begin
        parked_valid[thread] = 0;
        if (line_state(parked[thread].line) != LineAbsent) present_notice(parked[thread]);
        else if (parked[thread].write) remote_write(parked[thread].pa, parked[thread].value);
      end
    end

    // A directed write to a line this L1 does not hold needs no notice and lands at once.
    for (int index = 0; !inval_valid && index < directed.size() && directed[index].due <= cycle;) begin
      tb_notice_t notice;
      notice = directed[index];
      if (!notice_in_slot(notice.line)) begin
        index++;
        continue;
      end
      directed.delete(index);
      if (line_state(notice.line) == LineAbsent) begin
        if (notice.write) remote_write(notice.pa, notice.value);
        continue;
      end
      present_notice(notice);
    end

    // invalidation notice, held until taken
    if (!inval_valid) begin
      if (fill_index >= 0 && mshr[fill_index].kind == MissOwn && rng.chance(knobs.inval_after_own)) begin
        inval_valid = 1;
        inval.line = line_addr_t'(mshr[fill_index].line);
        inval.kind = InvalL2;
      end else if (notices.size() > 0) begin
        // a notice whose line left meanwhile is dropped, so no absent line is reported
        for (int index = 0; index < notices.size() && !inval_valid;) begin
          longint unsigned line;
          line = notices[index];
          if (!notice_in_slot(line)) begin
            index++;
            continue;
          end
          notices.delete(index);
          if (line_state(line) == LineAbsent) continue;
          inval_valid = 1;
          inval.line = line_addr_t'(line);
          inval.kind = InvalL2;
        end
      end else if (state.num() > 0 && rng.chance(knobs.evict_rate + knobs.l2_inval_rate)) begin
        longint unsigned candidates[$];
        foreach (state[line]) begin
          if (notice_in_slot(line)) candidates.push_back(line);
        end
        if (candidates.size() > 0) begin
          inval_valid = 1;
          inval.line = line_addr_t'(candidates[rng.range(0, candidates.size() - 1)]);
          inval.kind = rng.range(0, knobs.evict_rate + knobs.l2_inval_rate - 1) < knobs.evict_rate ?
              InvalEvict : InvalL2;
        end
      end
    end
  endfunction

  // Another hart's store, written to memory behind the block and recorded for
  // the reference model as a store of RemoteHart and one coherence-point write.
  function void remote_write(longint unsigned pa, longint unsigned value);
    bit [LineW-1:0] data;
    bit [LineBytes-1:0] mask;
    longint unsigned line;
    longint unsigned result;
    longint unsigned tval;
    longint unsigned physical;
    int word;
    line = pa >> LineOffW;
    word = int'((pa >> WordOffW) & (Banks - 1));
    data = '0;
    data[64*word+:64] = value;
    mask = '0;
    mask[8*word+:8] = '1;
    memory.write_line(line, data, mask);
    blsu_ref_map(RemoteHart, pa, pa, int'(PageOk));
    void'(blsu_ref_execute(RemoteHart, int'(OpStore), 0, pa & ~64'h7, int'(SizeDouble), 0, value, 0,
                           0, 0, result, tval, physical));
    blsu_ref_cache_write(RemoteHart, line, longint'(mask), data);
    remote_writes++;
    if (verbose > 0) note($sformatf("remote write PA %h data %h", pa, value));
  endfunction

  // In strict mode a fill goes into its thread's half and moves a line held in the
  // other half, which needs no notice because the line stays in the cache.
  function void apply_fill(longint unsigned line, miss_kind_e kind, thread_t thread);
    line_state_e current;
    current = line_state(line);
    if (kind == MissOwn) begin
      if (current != LineWritable) begin
        memory.grant_ownership(this, line);
        set_line(line, LineWritable);
      end
    end else if (current == LineAbsent) begin
      set_line(line, LineReadable);
    end
    if (slot.strict) begin
      line_ways[line] = int'(thread);
      line_filler[line] = int'(thread);
    end else if (current == LineAbsent) begin
      line_ways[line] = shared_half(line);
      line_filler[line] = int'(thread);
    end
  endfunction

  // SAMPLE
  function void sample(bit in_reset, logic [LoadPipes-1:0] rd_valid,
                       cache_rd_req_t [LoadPipes-1:0] rd_req, logic wr_valid,
                       cache_wr_req_t wr_req, logic miss_valid, miss_req_t miss_req,
                       logic inval_ready, logic [NumThreads-1:0] atomic_busy);
    bit lrsc_held;
    // reads
    for (int pipe = 0; pipe < LoadPipes; pipe++) begin
      read_valid[pipe] = !in_reset && rd_valid[pipe];
      read_req[pipe] = rd_req[pipe];
      read_strict[pipe] = slot.strict;
      read_log_last[pipe] = -1;
      if (!read_valid[pipe]) continue;
      if (!pa_owned(rd_req[pipe].pa, rd_req[pipe].thread)) begin
        fail($sformatf("cache read port %0d: thread %0d reads PA %h outside its pages", pipe,
                       rd_req[pipe].thread, rd_req[pipe].pa));
      end
      begin
        string problem;
        problem = core.atomic_read(int'(rd_req[pipe].thread), longint'(rd_req[pipe].pa), rd_req[pipe].need_writable);
        if (problem != "") fail($sformatf("cache read port %0d: %0s", pipe, problem));
      end
      if (rd_req[pipe].need_writable) begin
        atomic_read_cycle[rd_req[pipe].thread] = cycle;
        atomic_read_line[rd_req[pipe].thread] = rd_req[pipe].pa[PaW-1:LineOffW];
      end
      if (keep_read_log) begin
        tb_read_log_t entry;
        entry.cycle = cycle;
        entry.pipe = pipe;
        entry.thread = rd_req[pipe].thread;
        entry.pa = rd_req[pipe].pa;
        read_log_last[pipe] = read_log.size();
        read_log.push_back(entry);
      end
    end
    if (read_valid[0] && read_valid[1] &&
        rd_req[0].pa[LineOffW-1:WordOffW] == rd_req[1].pa[LineOffW-1:WordOffW]) begin
      fail($sformatf("cache reads of one cycle on bank %0d (PA %h and %h)",
                     rd_req[0].pa[LineOffW-1:WordOffW], rd_req[0].pa, rd_req[1].pa));
    end

    // write, decided on the state of this cycle
    write_valid = !in_reset && wr_valid;
    write_req = wr_req;
    if (write_valid) begin
      string problem;
      tb_write_log_t entry;
      tb_flight atomic;
      write_ok = line_state(wr_req.line) == LineWritable && visible(wr_req.line, wr_req.thread, slot.strict);
      if (wr_req.line == last_own_line && cycle > last_own_fill) own_retried = 1;
      if (!pa_owned(longint'(wr_req.line) << LineOffW, wr_req.thread)) begin
        fail($sformatf("cache write: thread %0d writes line %h outside its pages", wr_req.thread,
                       longint'(wr_req.line) << LineOffW));
      end
      if (wr_req.mask == 0) fail("cache write with an empty byte mask");
      atomic = core.atomic_for_write(int'(wr_req.thread), wr_req.line, wr_req.mask);
      if (atomic != null) begin
        check_window(atomic, wr_req.line);
        problem = core.atomic_write(atomic, line_state(wr_req.line) != LineAbsent ? copy[wr_req.line] : '0,
                                    wr_req.mask, wr_req.data, write_ok);
      end else begin
        problem = core.drain_write(id, wr_req.thread, wr_req.line, wr_req.mask, wr_req.data, write_ok);
      end
      if (problem != "") fail(problem);
      if (write_ok) begin
        blsu_ref_cache_write(id * NumThreads + int'(wr_req.thread), longint'(wr_req.line),
                             longint'(wr_req.mask), wr_req.data);
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (thread != int'(wr_req.thread)) core.reservation_clear(thread, cycle + 1, wr_req.line, 1);
        end
      end
      if (verbose > 0) note($sformatf("cache write thread %0d line %h mask %h %0s", wr_req.thread,
                                      longint'(wr_req.line) << LineOffW, wr_req.mask, write_ok ? "done" : "not writable"));
      entry.cycle = cycle;
      entry.thread = wr_req.thread;
      entry.line = wr_req.line;
      entry.mask = wr_req.mask;
      entry.done = write_ok;
      write_log.push_back(entry);
    end

    if (!in_reset && strict_mode) check_strict_miss(miss_valid, miss_req, miss_ready);

    // miss request taken
    if (!in_reset && miss_valid && miss_ready) begin
      int index;
      tb_miss_log_t entry;
      index = int'(miss_req.mshr);
      if (!pa_owned(longint'(miss_req.line) << LineOffW, miss_req.thread)) begin
        fail($sformatf("miss request: thread %0d requests line %h outside its pages",
                       miss_req.thread, longint'(miss_req.line) << LineOffW));
      end
      if (store_only.exists(miss_req.line) && miss_req.kind != MissOwn) begin
        fail($sformatf("read miss request for line %h, which only stores use",
                       longint'(miss_req.line) << LineOffW));
      end
      if (mshr[index].busy) begin
        fail($sformatf("miss request on MSHR %0d, which already has a request outstanding", index));
      end
      for (int other = 0; other < MshrEntries; other++) begin
        // Strict mode never joins a miss of the other thread, so each thread may have the line outstanding.
        if (mshr[other].busy && other != index && mshr[other].line == miss_req.line &&
            !(slot.strict && mshr[other].thread != miss_req.thread)) begin
          fail($sformatf("miss request for line %h on MSHR %0d while MSHR %0d has one outstanding",
                         longint'(miss_req.line) << LineOffW, index, other));
        end
      end
      mshr[index].busy = 1;
      mshr[index].line = miss_req.line;
      mshr[index].kind = miss_req.kind;
      mshr[index].thread = miss_req.thread;
      mshr[index].due = cycle + memory.fill_latency();
      memory.miss_taken(this, index);
      if (verbose > 0) note($sformatf("miss request MSHR %0d line %h %0s thread %0d", index,
                                      longint'(miss_req.line) << LineOffW, miss_req.kind == MissOwn ? "own" : "read", miss_req.thread));
      entry.cycle = cycle;
      entry.mshr = index;
      entry.line = miss_req.line;
      entry.kind = miss_req.kind;
      entry.thread = miss_req.thread;
      miss_log.push_back(entry);
    end

    // invalidation taken
    if (!in_reset && inval_valid && inval_ready) begin
      tb_inval_log_t entry;
      inval_taken = 1;
      invalidations++;
      for (int thread = 0; thread < NumThreads; thread++) core.reservation_clear(thread, cycle, inval.line, 0);
      if (inval.line == last_own_line && cycle - last_own_fill <= OwnershipHoldCycles && !own_retried) begin
        fail($sformatf("invalidation of line %h taken %0d cycles after its ownership fill, before the write retry",
                       longint'(inval.line) << LineOffW, cycle - last_own_fill));
      end
      if (verbose > 0) note($sformatf("invalidation line %h taken", longint'(inval.line) << LineOffW));
      entry.cycle = cycle;
      entry.line = inval.line;
      entry.kind = inval.kind;
      inval_log.push_back(entry);
    end
    // An LR's hold of notices on its line outlasts atomic_busy_o. It follows the line on
    // inval_i with or without a notice presented.
    lrsc_held = 0;
    for (int t = 0; t < NumThreads; t++) begin
      if (inval.line == atomic_read_line[t] && cycle - atomic_read_cycle[t] <= LrScHoldCycles + 1) begin
        lrsc_held = 1;
      end
    end
    // A head load's hold runs from its fill, or its last busy answer, for up to HeadHoldCycles
    // cycles, and the CSB's shorter hold falls inside that span.
    if (!in_reset && !inval_ready && cycle - last_fill > HeadHoldCycles + 1 &&
        cycle - last_busy > HeadHoldCycles + 2 && atomic_busy == 0 && !lrsc_held) begin
      fail(last_fill < 0 ? "inval_ready_o low with no fill before it and no atomic busy" :
           $sformatf("inval_ready_o low %0d cycles after the last fill, no atomic busy",
                     cycle - last_fill));
    end
    // NOTICE IN THE FILL CYCLE
    if (fill_notice != 0 && !in_reset && inval_valid && inval_ready && fill_index >= 0 &&
        inval.line == line_addr_t'(mshr[fill_index].line)) begin
      fail($sformatf("notice of line %h taken in the cycle of its fill done (MSHR %0d)",
                     longint'(inval.line) << LineOffW, fill_index));
    end
    if (!in_reset) core.check_atomic_cycle(atomic_busy);
  endfunction

  // From its last read to its write an atomic holds its line: no other
  // thread's write to the line and no invalidation is taken in between.
  function void check_window(tb_flight atomic, line_addr_t line);
    if (atomic.last_read < 0) return;
    foreach (write_log[index]) begin
      if (write_log[index].cycle >= atomic.last_read && write_log[index].done &&
          int'(write_log[index].thread) != atomic.thread && write_log[index].line == line) begin
        fail($sformatf("thread %0d wrote line %h in cycle %0d, inside the window of %0s (read %0d, write %0d)",
                       write_log[index].thread, longint'(line) << LineOffW, write_log[index].cycle, atomic.text(),
                       atomic.last_read, cycle));
      end
    end
    foreach (inval_log[index]) begin
      if (inval_log[index].cycle >= atomic.last_read && inval_log[index].line == line) begin
        fail($sformatf("invalidation of line %h taken in cycle %0d, inside the window of %0s (read %0d, write %0d)",
                       longint'(inval_log[index].line) << LineOffW, inval_log[index].cycle, atomic.text(),
                       atomic.last_read, cycle));
      end
    end
  endfunction

  // The miss handling is reset with the block, so requests outstanding at the
  // reset are dropped. Line state and pending invalidations stay.
  function void block_reset();
    for (int index = 0; index < MshrEntries; index++) mshr[index].busy = 0;
    fill_index = -1;
    read_valid = '{default: 0};
    write_valid = 0;
    miss_held = 0;
    miss_last_valid = 0;
  endfunction

  function void init_line_states(longint unsigned pa_page);
    for (int index = 0; index < LinesPerPage; index++) begin
      longint unsigned line;
      int pick;
      line = (pa_page >> LineOffW) + longint'(index);
      pick = rng.range(0, 999);
      if (pick < knobs.line_absent) set_line(line, LineAbsent);
      else if (pick < knobs.line_absent + knobs.line_readable) set_line(line, LineReadable);
      else set_line(line, LineWritable);
    end
  endfunction

  function int outstanding_of(int thread);
    int count;
    count = 0;
    foreach (mshr[index]) if (mshr[index].busy && int'(mshr[index].thread) == thread) count++;
    return count;
  endfunction

  function int outstanding();
    int count;
    count = 0;
    foreach (mshr[index]) if (mshr[index].busy) count++;
    return count;
  endfunction

  // Strict mode: a request is presented only in its owner's slot. One not taken
  // is withdrawn when the slot ends and comes back unchanged in the next one. A
  // request for a line that the other thread's atomic has read waits while that
  // atomic is uncommitted, which spans its line claim.
  function void check_strict_miss(logic miss_valid, miss_req_t miss_req, logic ready);
    if (miss_held && cycle == miss_held_cycle + NumThreads) begin
      if (miss_valid && miss_req == miss_held_req) begin
        miss_held = 0;
      end else if (core.atomic_on_line(1 - int'(miss_held_req.thread), longint'(miss_held_req.line))) begin
        miss_held_cycle = cycle;
      end else begin
        fail($sformatf("strict mode: thread %0d miss request on MSHR %0d not presented again in its next slot",
                       miss_held_req.thread, miss_held_req.mshr));
        miss_held = 0;
      end
    end
    if (miss_valid && miss_last_valid && miss_req.thread == miss_last_thread) begin
      fail($sformatf("strict mode: thread %0d miss requests in two consecutive cycles", miss_req.thread));
    end
    if (miss_valid && !ready) begin
      miss_held = 1;
      miss_held_req = miss_req;
      miss_held_cycle = cycle;
    end
    miss_last_valid = miss_valid;
    miss_last_thread = miss_req.thread;
  endfunction
endclass
