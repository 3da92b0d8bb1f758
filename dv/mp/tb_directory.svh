typedef struct {
  int              client;
  int              mshr;
  longint unsigned line;
  miss_kind_e      kind;
  longint          due;
  bit              started;
  bit              granted;
} tb_dir_request_t;

typedef struct {
  int              client;
  longint unsigned line;
  longint          due;
} tb_dir_notice_t;

// L2 and directory under every L1 model. Requests for one line are served in
// the order the L2 took them. A request starts once its fill latency has run,
// sends invalidations to the L1s that must give the line up, and is granted its
// fill done only when every one of them has let the line go. MSI states map to
// the L1 line states (absent, readable, writable).
class tb_directory extends tb_memory;
  tb_dir_request_t requests[$];
  tb_dir_notice_t pending[$];
  longint unsigned focus[$];  // lines of the running litmus iteration
  int inval_min = 0;
  int inval_max = 12;
  int focus_inval = 15;  // per mille and cycle, an L2 invalidation of a focus line
  int focus_evict = 0;  // per mille and cycle, an eviction of a focus line by an L1 holding it

  int started;
  int sent;
  int waits;  // cycles a started request spent waiting for an invalidation
  int focus_notices;

  function void read_plusargs();
    void'($value$plusargs("knob_inval_min=%d", inval_min));
    void'($value$plusargs("knob_inval_max=%d", inval_max));
    void'($value$plusargs("knob_focus_inval=%d", focus_inval));
    void'($value$plusargs("knob_focus_evict=%d", focus_evict));
  endfunction

  virtual function void miss_taken(tb_l1 client, int index);
    tb_dir_request_t request;
    for (int position = requests.size() - 1; position >= 0; position--) begin
      if (requests[position].client == client.id && requests[position].mshr == index) begin
        requests.delete(position);
      end
    end
    request.client = client.id;
    request.mshr = index;
    request.line = client.mshr[index].line;
    request.kind = client.mshr[index].kind;
    request.due = client.mshr[index].due;
    request.started = 0;
    request.granted = 0;
    requests.push_back(request);
  endfunction

  virtual function bit fill_allowed(tb_l1 client, int index);
    foreach (requests[position]) begin
      if (requests[position].client == client.id && requests[position].mshr == index) begin
        return requests[position].granted;
      end
    end
    fail($sformatf("L1 %0d MSHR %0d is due with no request at the L2", client.id, index));
    return 0;
  endfunction

  // The fill must find no other copy, so a lost invalidation shows up here.
  virtual function void grant_ownership(tb_l1 owner, longint unsigned line);
    foreach (clients[index]) begin
      if (clients[index] != owner && clients[index].line_state(line) != LineAbsent) begin
        fail($sformatf("ownership of line %h granted to L1 %0d while L1 %0d still holds it",
                       line << LineOffW, owner.id, index));
      end
    end
  endfunction

  function bit must_leave(tb_dir_request_t request, int client);
    line_state_e state;
    if (client == request.client) return 0;
    state = clients[client].line_state(request.line);
    if (request.kind == MissOwn) return state != LineAbsent;
    return state == LineWritable;
  endfunction

  function void step();
    // retire requests whose fill was applied
    for (int position = requests.size() - 1; position >= 0; position--) begin
      tb_dir_request_t request;
      request = requests[position];
      if (!clients[request.client].mshr[request.mshr].busy) requests.delete(position);
    end

    // invalidations after their random delay
    for (int position = pending.size() - 1; position >= 0; position--) begin
      if (pending[position].due <= cycle) begin
        clients[pending[position].client].l2_invalidate(pending[position].line);
        pending.delete(position);
      end
    end

    // start in order per line, then grant once the other copies are gone
    foreach (requests[position]) begin
      bit older;
      bit clear;
      older = 0;
      for (int earlier = 0; earlier < position; earlier++) begin
        if (requests[earlier].line == requests[position].line) older = 1;
      end
      if (older || requests[position].due > cycle) continue;
      if (!requests[position].started) begin
        requests[position].started = 1;
        started++;
        foreach (clients[client]) begin
          if (must_leave(requests[position], client)) begin
            tb_dir_notice_t notice;
            notice.client = client;
            notice.line = requests[position].line;
            notice.due = cycle + rng.range(inval_min, inval_max);
            pending.push_back(notice);
            sent++;
          end
        end
      end
      clear = 1;
      foreach (clients[client]) if (must_leave(requests[position], client)) clear = 0;
      requests[position].granted = clear;
      if (!clear) waits++;
    end

    // L2 capacity invalidations of the lines under test
    if (focus.size() > 0 && rng.chance(focus_inval)) begin
      longint unsigned line;
      int client;
      line = focus[rng.range(0, focus.size() - 1)];
      client = rng.range(0, clients.size() - 1);
      if (clients[client].line_state(line) != LineAbsent) focus_notices++;
      clients[client].l2_invalidate(line);
    end

    // evictions of the lines under test, dropped when the line leaves first
    if (focus.size() > 0 && rng.chance(focus_evict)) begin
      tb_notice_t notice;
      int client;
      notice.line = focus[rng.range(0, focus.size() - 1)];
      client = rng.range(0, clients.size() - 1);
      notice.due = cycle;
      notice.kind = InvalEvict;
      notice.write = 0;
      notice.pa = notice.line << LineOffW;
      notice.value = 0;
      if (clients[client].line_state(notice.line) != LineAbsent && clients[client].directed.size() < 4) begin
        clients[client].directed.push_back(notice);
        focus_notices++;
      end
    end
  endfunction

  // Initial state of a fresh line, coherent across the L1s.
  function void place_line(longint unsigned line);
    int pick;
    pick = rng.range(0, 3);
    if (pick == 1) begin
      foreach (clients[client]) if (rng.chance(600)) clients[client].set_line(line, LineReadable);
    end else if (pick == 2) begin
      clients[rng.range(0, clients.size() - 1)].set_line(line, LineWritable);
    end
  endfunction

  // Checked every cycle on the lines under test: a writable line has no other copy.
  function void check_single_writer();
    foreach (focus[position]) begin
      int holders;
      bit writable;
      holders = 0;
      writable = 0;
      foreach (clients[client]) begin
        line_state_e state;
        state = clients[client].line_state(focus[position]);
        if (state != LineAbsent) holders++;
        if (state == LineWritable) writable = 1;
      end
      if (writable && holders > 1) begin
        fail($sformatf("line %h writable in one L1 and present in another", focus[position] << LineOffW));
      end
    end
  endfunction

  function int busy_requests();
    return requests.size();
  endfunction
endclass
