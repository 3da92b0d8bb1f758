typedef struct {
  bit                 write;
  bit [CsrAddrW-1:0]  addr;
  longint unsigned    data;
  int                 id;
} tb_csr_req_t;

// Register port, one access per cycle.
class tb_csr;
  tb_csr_req_t queue[$];
  longint unsigned results[int];
  int next_id;
  bit read_now;
  int read_now_id;
  bit read_last;
  int read_last_id;

  logic valid;
  logic write;
  logic [CsrAddrW-1:0] addr;
  xdata_t wdata;

  function int request(bit write, int addr, longint unsigned data);
    tb_csr_req_t entry;
    entry.write = write;
    entry.addr = CsrAddrW'(addr);
    entry.data = data;
    entry.id = next_id++;
    queue.push_back(entry);
    return entry.id;
  endfunction

  function void drive(bit in_reset);
    valid = 0;
    write = 1'(rng.range(0, 1));
    addr = CsrAddrW'(rng.next());
    wdata = xdata_t'(rng.next());
    read_now = 0;
    if (in_reset || queue.size() == 0) return;
    begin
      tb_csr_req_t entry;
      entry = queue.pop_front();
      valid = 1;
      write = entry.write;
      addr = entry.addr;
      wdata = entry.data;
      read_now = !entry.write;
      read_now_id = entry.id;
    end
  endfunction

  function void sample(bit in_reset, logic rvalid, xdata_t rdata);
    if (!in_reset) begin
      if (rvalid !== read_last) begin
        fail($sformatf("csr_rvalid_o is %b, a read was %0s made in the cycle before", rvalid,
                       read_last ? "" : "not"));
      end
      if (read_last) results[read_last_id] = rdata;
    end
    read_last = read_now && !in_reset;
    read_last_id = read_now_id;
  endfunction
endclass

// The whole environment of one LSU.
class tb_env;
  tb_memory memory;
  tb_l1 l1;
  tb_tlb tlb;
  tb_core core;
  tb_csr csr;

  longint unsigned normal_pages[NumThreads][$];  // VA of each page
  longint unsigned fault_pages[NumThreads][$];
  longint unsigned access_pages[NumThreads][$];
  longint unsigned hot_lines[NumThreads][$];  // VA of each line
  longint unsigned pa_pages[$];
  bit pa_used[longint unsigned];

  bit in_reset = 1;
  longint max_cycles = 400000;
  int watchdog = 5000;

  // program mix, per mille
  int mix_fence = 30;
  int mix_store = 380;
  int mix_fault = 15;
  int mix_hot = 650;
  int mix_misaligned = 60;
  int mix_crossing = 15;
  int mix_atomic = 0;
  bit split_crossing;  // crossing accesses run as two halves and may cross lines and pages

  // A second LSU passes the first one's memory and its own index.
  function new(tb_memory shared = null, int lsu = 0);
    if (shared != null) memory = shared;
    else memory = new();
    l1 = new(lsu, memory);
    tlb = new();
    core = new(lsu);
    csr = new();
    l1.core = core;
    tlb.core = core;
    core.tlb = tlb;
    foreach (core.threads[thread]) blsu_ref_bind(core.threads[thread].hart, 0);
    void'($value$plusargs("mix_atomic=%d", mix_atomic));
    if ($test$plusargs("split_crossing")) set_split_crossing();
  endfunction

  function void set_split_crossing();
    split_crossing = 1;
    blsu_ref_split_mode(1);
  endfunction

  // PAGES AND MEMORY
  function longint unsigned new_pa_page();
    longint unsigned page;
    do begin
      page = (rng.next() % ((64'd1 << (PaW - PageBits)) - 64'h100)) + 64'h100;
    end while (pa_used.exists(page));
    pa_used[page] = 1;
    return page;
  endfunction

  function longint unsigned map_page(int thread, longint unsigned va, page_status_e status);
    longint unsigned pa;
    pa = 0;
    if (status == PageOk) begin
      longint unsigned page;
      page = new_pa_page();
      pa = page << PageBits;
      pa_pages.push_back(page);
      l1.page_thread[page] = thread;
      for (int word = 0; word < PageBytes / WordBytes; word++) begin
        set_dword(pa + longint'(word * WordBytes), rng.next());
      end
      l1.init_line_states(pa);
    end
    tlb.spaces[thread].map(va, pa, status);
    blsu_ref_map(core.threads[thread].hart, va, pa, int'(status));
    if (status == PageOk) normal_pages[thread].push_back(va);
    else if (status == PagePageFault) fault_pages[thread].push_back(va);
    else access_pages[thread].push_back(va);
    return pa;
  endfunction

  // A page of another thread mapped into this thread as well.
  function void share_page(int thread, longint unsigned va, longint unsigned pa);
    tlb.spaces[thread].map(va, pa, PageOk);
    blsu_ref_map(core.threads[thread].hart, va, pa, int'(PageOk));
    l1.shared_page[pa >> PageBits] = 1;
  endfunction

  // Initial memory, written to the L1 copy as well when the line is present.
  function void set_dword(longint unsigned pa, longint unsigned value);
    longint unsigned line;
    int word;
    memory.set_dword(pa, value);
    blsu_ref_mem_set(0, pa, value);
    line = pa >> LineOffW;
    word = int'((pa >> WordOffW) & (Banks - 1));
    if (l1.copy.exists(line)) l1.copy[line][64*word+:64] = value;
  endfunction

  function longint unsigned translate(int thread, longint unsigned va);
    tb_page_t page;
    page = tlb.spaces[thread].pages[va >> PageBits];
    return (page.ppn << PageBits) | (va & (PageBytes - 1));
  endfunction

  // The usual layout: normal pages low and one in the upper canonical half,
  // one page-fault page and one access-fault page per thread.
  function void standard_pages(int normal, int hot, bit faults);
    for (int thread = 0; thread < NumThreads; thread++) begin
      longint unsigned base;
      base = 64'h4000_0000 + longint'(thread) * 64'h0100_0000;
      for (int page = 0; page < normal; page++) begin
        if (page == normal - 1 && normal > 1) begin
          void'(map_page(thread, 64'hFFFF_FFFF_C000_0000 + longint'(thread) * 64'h0100_0000, PageOk));
        end else begin
          void'(map_page(thread, base + longint'(page) * PageBytes, PageOk));
        end
      end
      if (faults) begin
        void'(map_page(thread, 64'h5000_0000 + longint'(thread) * 64'h0100_0000, PagePageFault));
        void'(map_page(thread, 64'h5080_0000 + longint'(thread) * 64'h0100_0000, PageAccessFault));
      end
      for (int line = 0; line < hot; line++) begin
        longint unsigned page_va;
        page_va = normal_pages[thread][rng.range(0, normal_pages[thread].size() - 1)];
        hot_lines[thread].push_back(page_va + longint'(rng.range(0, LinesPerPage - 1)) * LineBytes);
      end
    end
  endfunction

  // Every page of both threads is held writable and every translation cached.
  function void warm_everything();
    foreach (pa_pages[index]) begin
      for (int line = 0; line < LinesPerPage; line++) begin
        l1.set_line((pa_pages[index] << (PageBits - LineOffW)) + longint'(line), LineWritable);
      end
    end
    tlb.set_capacity(1024);
    foreach (tlb.spaces[thread]) tlb.spaces[thread].prefill();
  endfunction

  // PROGRAMS
  function tb_op_t make_op(op_class_e op, longint unsigned va, mem_size_e size, bit sign,
                           longint unsigned data);
    tb_op_t result;
    result.op = op;
    result.func = AmoAdd;
    result.size = size;
    result.sign = sign;
    result.aq = 0;
    result.rl = 0;
    result.pred = 4'b0011;
    result.succ = 4'b0011;
    result.va = va;
    result.data = data;
    result.pc = 64'h8000_0000;
    result.imm = ImmW'(rng.next());
    result.base_delay = OperandRandom;
    result.data_delay = OperandRandom;
    result.hold = HoldNone;
    result.gap = 0;
    result.trace_check = 0;
    result.trace_value = 0;
    result.data_after = -1;
    result.data_add = 0;
    return result;
  endfunction

  function tb_op_t load(longint unsigned va, mem_size_e size, bit sign = 0);
    return make_op(OpLoad, va, size, sign, 0);
  endfunction

  function tb_op_t store(longint unsigned va, mem_size_e size, longint unsigned data);
    return make_op(OpStore, va, size, 0, data);
  endfunction

  function tb_op_t fence(bit [3:0] pred, bit [3:0] succ);
    tb_op_t op;
    op = make_op(OpFence, 0, SizeByte, 0, 0);
    op.pred = pred;
    op.succ = succ;
    return op;
  endfunction

  function tb_op_t amo(amo_func_e func, longint unsigned va, mem_size_e size, longint unsigned data,
                       bit aq = 0, bit rl = 0);
    tb_op_t op;
    op = make_op(OpAmo, va, size, 1, data);
    op.func = func;
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function tb_op_t lr(longint unsigned va, mem_size_e size, bit aq = 0, bit rl = 0);
    tb_op_t op;
    op = make_op(OpLr, va, size, 1, 0);
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function tb_op_t sc(longint unsigned va, mem_size_e size, longint unsigned data, bit aq = 0, bit rl = 0);
    tb_op_t op;
    op = make_op(OpSc, va, size, 1, data);
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  // AMOs of every function, LR and SC, word or double, mostly aligned
  function tb_op_t random_atomic(int thread);
    amo_func_e functions[9];
    tb_op_t op;
    mem_size_e size;
    longint unsigned va;
    int pick;
    functions = '{AmoSwap, AmoAdd, AmoXor, AmoAnd, AmoOr, AmoMin, AmoMax, AmoMinu, AmoMaxu};
    size = rng.chance(500) ? SizeWord : SizeDouble;
    va = random_va(thread, size, 1);
    if (!rng.chance(50)) va = va & ~longint'(size_bytes(size) - 1);
    pick = rng.range(0, 9);
    if (pick < 7) op = amo(functions[rng.range(0, 8)], va, size, rng.next());
    else if (pick < 8) op = lr(va, size);
    else op = sc(va, size, rng.next());
    op.aq = 1'(rng.range(0, 1));
    op.rl = 1'(rng.range(0, 1));
    return op;
  endfunction

  function void add(int thread, tb_op_t op);
    op.pc = 64'h8000_0000 + longint'(thread) * 64'h10_0000 +
        longint'(core.threads[thread].ops.size()) * 4;
    core.threads[thread].ops.push_back(op);
  endfunction

  function bit next_page_normal(int thread, longint unsigned va);
    longint unsigned next;
    next = (va | (PageBytes - 1)) + 1;
    foreach (normal_pages[thread][index]) if (normal_pages[thread][index] == next) return 1;
    return 0;
  endfunction

  function longint unsigned random_va(int thread, mem_size_e size, bit allow_fault);
    longint unsigned line;
    int bytes;
    int word;
    int offset;
    int pick;
    bytes = size_bytes(size);
    if (allow_fault && rng.chance(mix_fault) && fault_pages[thread].size() > 0) begin
      longint unsigned page;
      page = rng.chance(500) ? fault_pages[thread][0] : access_pages[thread][0];
      return page + longint'(rng.range(0, PageBytes / bytes - 1) * bytes);
    end
    if (hot_lines[thread].size() > 0 && rng.chance(mix_hot)) begin
      line = hot_lines[thread][rng.range(0, hot_lines[thread].size() - 1)];
    end else begin
      line = normal_pages[thread][rng.range(0, normal_pages[thread].size() - 1)] +
          longint'(rng.range(0, LinesPerPage - 1)) * LineBytes;
    end
    word = rng.range(0, Banks - 1);
    pick = rng.range(0, 999);
    if (bytes > 1 && pick < mix_crossing) begin
      if (split_crossing && rng.chance(400)) begin
        word = Banks - 1;
        if (rng.chance(300)) line = line | (PageBytes - LineBytes);
      end
      // stays inside the page unless the next page is mapped and the halves are split
      if ((line & (PageBytes - 1)) == PageBytes - LineBytes && word == Banks - 1 &&
          !(split_crossing && next_page_normal(thread, line))) begin
        word = Banks - 2;
      end
      offset = rng.range(WordBytes - bytes + 1, WordBytes - 1);
    end else if (bytes > 1 && pick < mix_crossing + mix_misaligned) begin
      offset = rng.range(0, WordBytes - bytes);
    end else begin
      offset = rng.range(0, WordBytes / bytes - 1) * bytes;
    end
    return line + longint'(word * WordBytes + offset);
  endfunction

  function tb_op_t random_op(int thread);
    int pick;
    mem_size_e size;
    pick = rng.range(0, 999);
    size = mem_size_e'(rng.range(0, 3));
    if (pick < mix_fence) begin
      tb_op_t op;
      op = make_op(rng.chance(200) ? OpFenceTso : OpFence, 0, SizeByte, 0, 0);
      case (rng.range(0, 4))
        0: begin op.pred = 4'b0001; op.succ = 4'b0010; end
        1: begin op.pred = 4'b0011; op.succ = 4'b0011; end
        2: begin op.pred = 4'b0010; op.succ = 4'b0011; end
        3: begin op.pred = 4'b0001; op.succ = 4'b0001; end
        default: begin op.pred = 4'b1111; op.succ = 4'b1111; end
      endcase
      return op;
    end
    if (pick < mix_fence + mix_store) begin
      return store(random_va(thread, size, 1), size, rng.next());
    end
    if (pick < mix_fence + mix_store + mix_atomic) return random_atomic(thread);
    return load(random_va(thread, size, 1), size, 1'(rng.range(0, 1)));
  endfunction

  function void random_program(int thread, int count);
    for (int index = 0; index < count; index++) add(thread, random_op(thread));
  endfunction

  // RESET
  function void enter_reset();
    in_reset = 1;
    core.block_reset();
    core.strict_mode = 0;
    core.mode_settled = 1;
    l1.block_reset();
    l1.strict_mode = 0;
    csr.queue.delete();
  endfunction

  // Committed stores still in the CSB were lost with the reset, so the model
  // memory restarts from the memory the cache holds.
  function void leave_reset();
    in_reset = 0;
    core.first_cycle = 1;
    core.last_progress = cycle;
    foreach (pa_pages[index]) begin
      for (int word = 0; word < PageBytes / WordBytes; word++) begin
        longint unsigned pa;
        pa = (pa_pages[index] << PageBits) + longint'(word * WordBytes);
        blsu_ref_mem_set(0, pa, memory.get_dword(pa));
      end
    end
  endfunction

  // END OF TEST
  function void compare_memory();
    foreach (pa_pages[index]) begin
      for (int word = 0; word < PageBytes / WordBytes; word++) begin
        longint unsigned pa;
        longint unsigned expected;
        longint unsigned seen;
        pa = (pa_pages[index] << PageBits) + longint'(word * WordBytes);
        expected = blsu_ref_mem_get(0, pa);
        seen = memory.get_dword(pa);
        if (expected != seen) begin
          fail($sformatf("memory at PA %h holds %h, the model expects %h", pa, seen, expected));
          return;
        end
      end
    end
  endfunction

  function void check_drained();
    foreach (core.threads[thread]) begin
      if (!core.threads[thread].drain.all_written()) begin
        fail($sformatf("thread %0d: %0d committed stores never reached the cache", thread,
                       core.threads[thread].drain.pending()));
      end
    end
  endfunction

  function void watch();
    if (!core.finished() && !in_reset && cycle - core.last_progress > watchdog) begin
      string text;
      text = $sformatf("no op committed for %0d cycles", watchdog);
      foreach (core.threads[thread]) begin
        tb_thread th;
        th = core.threads[thread];
        if (th.rob.size() > 0) text = {text, $sformatf("; thread %0d head %0s done %0d", thread,
                                                      th.rob[0].text(), th.rob[0].done_cycle)};
        else text = {text, $sformatf("; thread %0d at op %0d of %0d", thread, th.next_index,
                                     th.ops.size())};
      end
      fail(text);
    end
    if (cycle > max_cycles) fail($sformatf("cycle limit of %0d reached", max_cycles));
  endfunction
endclass
