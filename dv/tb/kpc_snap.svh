// Pin values of one cycle and the delayed reference stream

typedef struct {
  longint unsigned cycle;
  bit              rst_n;
  bit              rst_pulse;  // reset pin fell and rose again since the last edge
  logic [MaxCores-1:0][NumTapsFixed-1:0] code;
  logic [MaxCores-1:0]                   evt_valid;
  disp_t     [MaxCores-1:0]              slots;
  core_out_t [MaxCores-1:0]              core_out;
  vr_req_t   [MaxDomains-1:0]            vr_req;
  vr_rsp_t   [MaxDomains-1:0]            vr_rsp;
  cg_req_t   [MaxDomains-1:0]            cg_req;
  cg_rsp_t   [MaxDomains-1:0]            cg_rsp;
  logic                                  irq;
  axi_lite_rsp_t                         axi_rsp;
  logic                                  prochot_n;
  temp_t     [31:0]                      sensor;
  pwr_t                                  plat_pwr_limit;
  int                                    count[MaxCores];  // detector count before bubbles
} kpc_snap_t;

// Cycles since the reset pin rose, counting the cycle of the rise as 1
function automatic int unsigned next_release_count(int unsigned rel, bit rst_n, bit rst_pulse);
  if (!rst_n) return 0;
  if (rst_pulse) return 1;
  return (rel < 1000000) ? rel + 1 : rel;
endfunction

// Reference model fed in cycle order, with register writes at the edge they change state
class kpc_ref_model extends kpc_scoreboard;
  function new(string name);
    super.new(name);
  endfunction

  // Values of cycle s.cycle; the model checks them and advances to the next edge
  virtual function void cycle(const ref kpc_snap_t s);
  endfunction

  // Clock edge at the end of cycle s.cycle, after every model has seen the cycle
  virtual function void clock_edge(const ref kpc_snap_t s);
  endfunction

  // Accepted write changing state at the edge that ends this cycle
  virtual function void write_edge(axi_access_t acc);
  endfunction
endclass

// Collects accesses and snapshots and replays them in order with a delay
class kpc_ref_stream extends kpc_axi_observer;
  int unsigned delay = 256;
  kpc_snap_t   snaps[$];
  axi_access_t writes[$];
  kpc_ref_model models[$];
  longint unsigned last_cycle = 0;
  bit          have_last = 1'b0;

  function new();
    super.new("ref_stream");
  endfunction

  // Keep accepted writes sorted by the cycle in which they change state
  virtual function void access_done(axi_access_t acc);
    int pos;
    if (!acc.write || acc.status != AxiOkay) return;
    if (have_last && acc.hs_cycle + 2 <= last_cycle)
      error($sformatf("write to 0x%04h at cycle %0d completed after the reference passed it",
                      acc.addr, acc.hs_cycle));
    pos = writes.size();
    while (pos > 0 && writes[pos-1].hs_cycle > acc.hs_cycle) pos--;
    writes.insert(pos, acc);
  endfunction

  function void push(const ref kpc_snap_t s);
    snaps.push_back(s);
    while (snaps.size() > delay) process_one();
  endfunction

  function void process_one();
    kpc_snap_t s = snaps.pop_front();
    foreach (models[i]) models[i].cycle(s);
    foreach (models[i]) models[i].clock_edge(s);
    while (writes.size() > 0 && writes[0].hs_cycle + 2 <= s.cycle) begin
      axi_access_t w = writes.pop_front();
      foreach (models[i]) models[i].write_edge(w);
    end
    last_cycle = s.cycle;
    have_last = 1'b1;
  endfunction

  function void flush();
    while (snaps.size() > 0) process_one();
  endfunction
endclass
