// L2 and memory shared by every L1 model. Line data lives here, line state in
// each L1, so two LSU instances can later sit on one coherent memory.
class tb_memory;
  bit [LineW-1:0] lines[longint unsigned];  // by line address, PA[47:6]
  tb_l1 clients[$];

  function void attach(tb_l1 client);
    clients.push_back(client);
  endfunction

  function bit [LineW-1:0] read_line(longint unsigned line);
    if (lines.exists(line)) return lines[line];
    return '0;
  endfunction

  function void write_line(longint unsigned line, bit [LineW-1:0] data, bit [LineBytes-1:0] mask);
    bit [LineW-1:0] merged;
    merged = read_line(line);
    for (int index = 0; index < LineBytes; index++) begin
      if (mask[index]) merged[8*index+:8] = data[8*index+:8];
    end
    lines[line] = merged;
  endfunction

  function void set_dword(longint unsigned pa, longint unsigned value);
    bit [LineW-1:0] data;
    longint unsigned line;
    int word;
    line = pa >> LineOffW;
    word = int'((pa >> WordOffW) & (Banks - 1));
    data = read_line(line);
    data[64*word+:64] = value;
    lines[line] = data;
  endfunction

  function longint unsigned get_dword(longint unsigned pa);
    bit [LineW-1:0] data;
    int word;
    data = read_line(pa >> LineOffW);
    word = int'((pa >> WordOffW) & (Banks - 1));
    return data[64*word+:64];
  endfunction

  function int fill_latency();
    return rng.range(knobs.fill_min, knobs.fill_max);
  endfunction

  // An ownership grant takes the line from every other L1.
  virtual function void grant_ownership(tb_l1 owner, longint unsigned line);
    foreach (clients[index]) begin
      if (clients[index] != owner) clients[index].l2_invalidate(line);
    end
  endfunction

  // Hooks for a coherent L2 with more than one L1
  virtual function void miss_taken(tb_l1 client, int index);
  endfunction

  virtual function bit fill_allowed(tb_l1 client, int index);
    return 1;
  endfunction
endclass

// One committed store as it must reach the cache write port.
typedef struct {
  longint unsigned pa;
  int              bytes;
  longint unsigned data;
  longint          commit_cycle;
  int              order;  // commit order within the thread since reset
} tb_store_t;

// Per-thread drain order. Stores must reach the cache in commit order, each
// exactly once, and a line write may merge a run of consecutive stores to its
// line. Equal data can make the merged count ambiguous, so every count that
// fits the writes seen so far is kept.
class tb_drain;
  int thread;
  tb_store_t stores[$];
  int frontier[$];
  int retired;  // stores dropped from the front of the queue
  int committed;
  longint last_write_cycle = -1;
  int writes;
  int merged_writes;

  function new(int thread);
    this.thread = thread;
    clear();
  endfunction

  function void clear();
    stores.delete();
    frontier.delete();
    frontier.push_back(0);
    retired = 0;
    committed = 0;
  endfunction

  function void commit(longint unsigned pa, int bytes, longint unsigned data);
    tb_store_t store;
    store.pa = pa;
    store.bytes = bytes;
    store.data = data;
    store.commit_cycle = cycle;
    store.order = committed;
    stores.push_back(store);
    committed++;
  endfunction

  // Counts of stores written that this write can follow from one start.
  function void match_from(int start, longint unsigned line, bit [LineBytes-1:0] mask,
                        bit [LineW-1:0] data, longint write_cycle, ref int ends[$]);
    bit [LineBytes-1:0] merged_mask;
    bit [LineW-1:0] merged;
    merged_mask = '0;
    merged = '0;
    for (int position = start; position < stores.size(); position++) begin
      tb_store_t store;
      bit same;
      store = stores[position];
      if ((store.pa >> LineOffW) != line) break;
      if (store.commit_cycle >= write_cycle) break;
      for (int index = 0; index < store.bytes; index++) begin
        int offset;
        offset = int'(store.pa & (LineBytes - 1)) + index;
        merged_mask[offset] = 1'b1;
        merged[8*offset+:8] = store.data[8*index+:8];
      end
      if ((merged_mask & ~mask) != 0) break;
      if (merged_mask != mask) continue;
      same = 1;
      for (int index = 0; index < LineBytes; index++) begin
        if (mask[index] && merged[8*index+:8] != data[8*index+:8]) same = 0;
      end
      if (same) ends.push_back(position + 1);
    end
  endfunction

  // Returns an empty string when the write fits.
  function string write(longint unsigned line, bit [LineBytes-1:0] mask, bit [LineW-1:0] data,
                        bit effective);
    int ends[$];
    int next[$];
    int lowest;
    foreach (frontier[index]) begin
      ends.delete();
      match_from(frontier[index], line, mask, data, cycle, ends);
      foreach (ends[position]) begin
        if (!(ends[position] inside {next})) next.push_back(ends[position]);
      end
    end
    if (next.size() == 0) return describe(line, mask);
    if (!effective) return "";
    writes++;
    if (next.min()[0] - frontier.min()[0] > 1) merged_writes++;
    frontier = next;
    last_write_cycle = cycle;
    lowest = frontier.min()[0];
    for (int count = 0; count < lowest; count++) void'(stores.pop_front());
    retired += lowest;
    foreach (frontier[index]) frontier[index] -= lowest;
    return "";
  endfunction

  function bit all_written();
    return stores.size() inside {frontier};
  endfunction

  function int pending();
    return stores.size() - frontier.min()[0];
  endfunction

  function string describe(longint unsigned line, bit [LineBytes-1:0] mask);
    string text;
    text = $sformatf("thread %0d line write %h mask %h matches none of its next committed stores",
                     thread, line << LineOffW, mask);
    for (int position = frontier.min()[0]; position < stores.size() && position < frontier.min()[0] + 4;
         position++) begin
      text = {text, $sformatf("; next store pa=%h bytes=%0d data=%h committed at %0d",
                              stores[position].pa, stores[position].bytes, stores[position].data,
                              stores[position].commit_cycle)};
    end
    if (stores.size() == frontier.min()[0]) text = {text, "; no committed store is waiting"};
    return text;
  endfunction
endclass
