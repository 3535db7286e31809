// Load ports and TLB of one cache: issue, one response per load, value check
module mdl_tb_load_bfm
  import mdl_pkg::*;
  import mdl_tb_pkg::*;
#(
    parameter int CACHE = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    output logic      [NUM_LD_PORTS-1:0] ld_req_valid,
    input  logic      [NUM_LD_PORTS-1:0] ld_req_ready,
    output ld_req_t   [NUM_LD_PORTS-1:0] ld_req,
    input  logic      [NUM_LD_PORTS-1:0] ld_resp_valid,
    input  ld_resp_t  [NUM_LD_PORTS-1:0] ld_resp,
    input  logic      [NUM_LD_PORTS-1:0] tlb_req_valid,
    input  tlb_req_t  [NUM_LD_PORTS-1:0] tlb_req,
    output tlb_resp_t [NUM_LD_PORTS-1:0] tlb_resp
);

  typedef struct {
    bit       busy;
    ld_item_t item;
    paddr_t   paddr;
    status_e  expect_tlb;
    longint   accept;
  } slot_t;

  slot_t                   slots       [NUM_LD_PORTS] [NUM_TAGS];
  bit                      presenting  [NUM_LD_PORTS];
  ld_item_t                shown       [NUM_LD_PORTS];
  logic     [LD_TAG_W-1:0] shown_tag   [NUM_LD_PORTS];
  int                      next_tag    [NUM_LD_PORTS];
  int                      outstanding;

  initial begin
    ld_req_valid = '0;
    ld_req = '0;
  end

  // TLB answers from a register of the request
  for (genvar p = 0; p < NUM_LD_PORTS; p++) begin : g_tlb
    always @(posedge clk or negedge rst_n) begin
      tlb_entry_t entry;
      if (!rst_n) begin
        tlb_resp[p] <= '0;
      end else begin
        // One request for each core load taken, in that cycle, and no other
        if (tlb_req_valid[p] !== (ld_req_valid[p] && (ld_req_ready[p] === 1'b1)))
          tb_error($sformatf("cache %0d tlb_req_valid[%0d] is %b with load taken %b", CACHE, p,
                             tlb_req_valid[p], ld_req_valid[p] && (ld_req_ready[p] === 1'b1)));
        else if (tlb_req_valid[p] && (tlb_req[p].vpn !== ld_req[p].vaddr[VA_W-1:PAGE_OFF_W]))
          tb_error($sformatf("cache %0d tlb_req[%0d].vpn %h, load taken at page %h", CACHE, p,
                             tlb_req[p].vpn, ld_req[p].vaddr[VA_W-1:PAGE_OFF_W]));
        entry = tlb_lookup(CACHE, tlb_req[p].vpn);
        tlb_resp[p].hit   <= entry.hit;
        tlb_resp[p].fault <= entry.fault;
        tlb_resp[p].ppn   <= entry.ppn;
      end
    end
  end

  function automatic int free_tag(int port);
    for (int i = 0; i < NUM_TAGS; i++) begin
      int tag;
      tag = (next_tag[port] + i) % NUM_TAGS;
      if (!slots[port][tag].busy) begin
        next_tag[port] = (tag + 1) % NUM_TAGS;
        return tag;
      end
    end
    return -1;
  endfunction

  // Drive
  always @(negedge clk) begin
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      if (!rst_n) begin
        presenting[p] = 1'b0;
      end else if (!presenting[p] && ld_q[CACHE][p].size() > 0 &&
                   ld_q[CACHE][p][0].not_before <= cycle && !chance(
              ld_gap_pct
          )) begin
        int tag;
        tag = free_tag(p);
        if (tag >= 0) begin
          shown[p] = ld_q[CACHE][p].pop_front();
          shown_tag[p] = tag[LD_TAG_W-1:0];
          presenting[p] = 1'b1;
        end
      end
      ld_req_valid[p] <= presenting[p];
      ld_req[p].tag <= shown_tag[p];
      ld_req[p].vaddr <= shown[p].vaddr;
      ld_req[p].size <= shown[p].size;
      ld_req[p].sign <= shown[p].sign;
      ld_req[p].pc <= shown[p].pc;
    end
  end

  // Sample at the clock edge, before the cache's registers change
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        for (int t = 0; t < NUM_TAGS; t++) slots[p][t].busy = 1'b0;
        presenting[p] = 1'b0;
      end
      outstanding = 0;
    end else begin
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        if (ld_resp_valid[p] === 1'b1) response(p, ld_resp[p]);
        else if (ld_resp_valid[p] !== 1'b0)
          tb_error($sformatf("cache %0d ld_resp_valid[%0d] unknown", CACHE, p));
      end
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        if (ld_req_valid[p] && ld_req_ready[p] === 1'b1) accept(p);
      end
    end
    ld_outstanding[CACHE] = outstanding;
    for (int p = 0; p < NUM_LD_PORTS; p++) if (presenting[p]) ld_outstanding[CACHE]++;
  end

  function automatic void accept(int port);
    tlb_entry_t entry;
    slot_t slot;
    slot.busy = 1'b1;
    slot.item = shown[port];
    slot.accept = cycle;
    entry = tlb_lookup(CACHE, shown[port].vaddr[VA_W-1:PAGE_OFF_W]);
    slot.paddr = {entry.ppn, shown[port].vaddr[PAGE_OFF_W-1:0]};
    slot.expect_tlb = entry.fault ? STATUS_TLB_FAULT : !entry.hit ? STATUS_TLB_MISS : STATUS_DONE;
    slots[port][shown_tag[port]] = slot;
    presenting[port] = 1'b0;
    outstanding++;
  endfunction

  function automatic void response(int port, ld_resp_t resp);
    slot_t slot;
    ld_check_t chk;
    ld_log_t rec;
    if (resp.status != STATUS_RETRY) last_progress = cycle;
    if (!slots[port][resp.tag].busy) begin
      tb_error($sformatf(
               "cache %0d port %0d: response with tag %0d that has no load", CACHE, port, resp.tag
               ));
      return;
    end
    slot = slots[port][resp.tag];
    slots[port][resp.tag].busy = 1'b0;
    outstanding--;

    rec.id = slot.item.id;
    rec.cache = CACHE;
    rec.port = port;
    rec.paddr = slot.paddr;
    rec.size = slot.item.size;
    rec.accept = slot.accept;
    rec.resp = cycle;
    rec.status = resp.status;
    rec.data = resp.data;
    ld_log[slot.item.id] = rec;

    if (slot.expect_tlb != STATUS_DONE) begin
      tb_check(resp.status == slot.expect_tlb, $sformatf(
               "cache %0d port %0d load id %0d: status %s, TLB said %s",
               CACHE,
               port,
               slot.item.id,
               resp.status.name(),
               slot.expect_tlb.name()
               ));
      return;
    end
    if (resp.status == STATUS_RETRY) begin
      loads_retried++;
      if (ld_reissue_retry) ld_q[CACHE][port].push_back(slot.item);
      return;
    end
    if (resp.status != STATUS_DONE && resp.status != STATUS_ERROR) begin
      tb_error($sformatf(
               "cache %0d port %0d load id %0d: status %s without a TLB miss",
               CACHE,
               port,
               slot.item.id,
               resp.status.name()
               ));
      return;
    end
    loads_done++;
    if (resp.status == STATUS_ERROR) loads_error++;
    chk.cache = CACHE;
    chk.port = port;
    chk.paddr = slot.paddr;
    chk.size = slot.item.size;
    chk.sign = slot.item.sign;
    chk.accept = slot.accept;
    chk.resp = cycle;
    chk.status = resp.status;
    chk.data = resp.data;
    chk.id = slot.item.id;
    refm.load_check(chk);
  endfunction

endmodule
