typedef struct {
  longint unsigned ppn;
  page_status_e    status;
} tb_page_t;

// One thread's page map, its small TLB and its walks.
class tb_tlb_space;
  tb_page_t pages[longint unsigned];  // by VPN
  longint unsigned cached[$];  // VPNs held, oldest first
  bit walk_busy[WalkTags];
  longint unsigned walk_vpn[WalkTags];
  longint walk_done[WalkTags];
  int capacity;

  function void map(longint unsigned va, longint unsigned pa, page_status_e status);
    tb_page_t page;
    page.ppn = pa >> PageBits;
    page.status = status;
    pages[va >> PageBits] = page;
  endfunction

  function bit holds(longint unsigned vpn);
    return vpn inside {cached};
  endfunction

  function void install(longint unsigned vpn);
    if (holds(vpn)) return;
    cached.push_back(vpn);
    while (cached.size() > capacity) void'(cached.pop_front());
  endfunction

  function void prefill();
    foreach (pages[vpn]) install(vpn);
  endfunction
endclass

class tb_tlb;
  tb_core core;  // an LR asks on the store-address pipe with load access
  tb_tlb_space spaces[NumThreads];

  // requests of the last cycle, answered now
  bit request_valid[TlbPorts];
  tlb_req_t request[TlbPorts];

  // port values
  tlb_resp_t resp[TlbPorts];
  walk_mask_t wake[NumThreads];

  int requests;
  int misses;
  int walks;

  function new();
    foreach (spaces[thread]) begin
      spaces[thread] = new();
      spaces[thread].capacity = knobs.tlb_entries;
    end
  endfunction

  function void set_capacity(int entries);
    foreach (spaces[thread]) spaces[thread].capacity = entries;
  endfunction

  function tlb_resp_t answer(tlb_req_t req);
    tlb_resp_t result;
    tb_tlb_space space;
    longint unsigned vpn;
    int tag;
    space = spaces[req.thread];
    vpn = req.va >> PageBits;
    result.pa = pa_t'(rng.next());
    result.walk_tag = walk_tag_t'(rng.range(0, WalkTags - 1));
    if (space.holds(vpn) && space.pages.exists(vpn)) begin
      case (space.pages[vpn].status)
        PageOk: begin
          result.status = TlbHit;
          result.pa = pa_t'((space.pages[vpn].ppn << PageBits) | (req.va & (PageBytes - 1)));
        end
        PagePageFault: result.status = TlbPageFault;
        default: result.status = TlbAccessFault;
      endcase
      return result;
    end

    // miss: join a walk of the page, start one, or share a busy tag
    misses++;
    result.status = TlbMiss;
    tag = -1;
    for (int index = 0; index < WalkTags; index++) begin
      if (space.walk_busy[index] && space.walk_vpn[index] == vpn) tag = index;
    end
    if (tag < 0) begin
      for (int index = 0; index < WalkTags; index++) begin
        if (!space.walk_busy[index] && tag < 0) tag = index;
      end
      if (tag >= 0) begin
        space.walk_busy[tag] = 1;
        space.walk_vpn[tag] = vpn;
        space.walk_done[tag] = cycle + rng.range(knobs.walk_min, knobs.walk_max);
        walks++;
      end else begin
        tag = rng.range(0, WalkTags - 1);
      end
    end
    result.walk_tag = walk_tag_t'(tag);
    return result;
  endfunction

  function void drive();
    for (int port = 0; port < TlbPorts; port++) begin
      if (request_valid[port]) begin
        resp[port] = answer(request[port]);
      end else begin
        resp[port].status = tlb_status_e'(rng.range(0, 3));
        resp[port].pa = pa_t'(rng.next());
        resp[port].walk_tag = walk_tag_t'(rng.range(0, WalkTags - 1));
      end
    end

    // Walks finishing now, including those started by the answers above.
    for (int thread = 0; thread < NumThreads; thread++) begin
      wake[thread] = '0;
      for (int tag = 0; tag < WalkTags; tag++) begin
        if (spaces[thread].walk_busy[tag] && spaces[thread].walk_done[tag] <= cycle) begin
          wake[thread][tag] = 1'b1;
          spaces[thread].walk_busy[tag] = 0;
          spaces[thread].install(spaces[thread].walk_vpn[tag]);
        end
      end
    end
  endfunction

  function void sample(bit in_reset, logic [TlbPorts-1:0] valid, tlb_req_t [TlbPorts-1:0] req);
    for (int port = 0; port < TlbPorts; port++) begin
      request_valid[port] = !in_reset && valid[port];
      request[port] = req[port];
      if (!request_valid[port]) continue;
      requests++;
      if (!spaces[req[port].thread].pages.exists(req[port].va >> PageBits)) begin
        fail($sformatf("TLB port %0d: thread %0d request for VA %h outside its mapped pages",
                       port, req[port].thread, req[port].va));
      end
      if (port == TlbStaPort && req[port].access != AccessStore &&
          !(core != null && core.live_lr(int'(req[port].thread), longint'(req[port].va)))) begin
        fail($sformatf("TLB port %0d (store-address pipe) request with load access", port));
      end
      if (port != TlbStaPort && req[port].access != AccessLoad) begin
        fail($sformatf("TLB port %0d (load pipe) request with store access", port));
      end
    end
  endfunction
endclass
