// Register mirror with shadow copies and timebase, in reference time

class kpc_reg_ref extends kpc_ref_model;
  kpc_reg_table tbl;
  logic [31:0] cur[int];      // value a read returns (pending copy of shadowed registers)
  logic [31:0] act[int];      // active copy of shadowed registers
  bit          shadow[int];
  logic [31:0] mask[int];

  // Value of get() at every address, kept with the arrays above, because the
  // models read registers every cycle and an associative lookup is slow
  logic [31:0] view[65536];

  // Reset tracking
  int unsigned rst_sync_stages = 2;
  int unsigned rel = 0;       // consecutive cycles with the reset pin high
  bit          in_reset = 1'b1;
  longint unsigned t = 0;     // cycles since the first cycle after release

  // Timebase
  int unsigned win = 400, per = 100;
  int unsigned wcnt = 0, pcnt = 0;
  bit          window_now = 1'b0;
  bit          period_now = 1'b0;
  bit          tb_dirty = 1'b0;
  longint unsigned tb_write_cycle = 0;
  longint unsigned periods = 0;
  longint unsigned last_period_cycle = 0;
  int unsigned recip_latency = 28;

  function new();
    super.new("reg_ref");
    tbl = new();
    foreach (tbl.regs[i]) begin
      shadow[tbl.regs[i].addr] = tbl.regs[i].shadow;
      mask[tbl.regs[i].addr] = tbl.regs[i].mask;
    end
    foreach (view[a]) view[a] = '0;
    reset_regs();
  endfunction

  function void reset_regs();
    foreach (tbl.regs[i]) begin
      cur[tbl.regs[i].addr] = tbl.regs[i].reset;
      act[tbl.regs[i].addr] = tbl.regs[i].reset;
    end
    foreach (cur[a]) refresh(a);
    win = 400;
    per = 100;
    wcnt = 0;
    pcnt = 0;
    tb_dirty = 1'b0;
  endfunction

  // Value the units see in the current cycle
  function logic [31:0] get(logic [15:0] addr);
    return view[addr];
  endfunction

  // Update the view of one register
  function void refresh(int addr);
    view[addr[15:0]] = shadow[addr] ? act[addr] : cur[addr];
  endfunction

  function logic [31:0] pending(logic [15:0] addr);
    return cur.exists(addr) ? cur[addr] : '0;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);
    in_reset = rel <= rst_sync_stages;
    window_now = 1'b0;
    period_now = 1'b0;
    if (in_reset) begin
      reset_regs();
      t = 0;
      return;
    end

    // Strobes of this cycle
    window_now = (wcnt + 1 >= win);
    period_now = window_now && (pcnt + 1 >= per);
    if (window_now) begin
      wcnt = 0;
      pcnt = period_now ? 0 : pcnt + 1;
    end else begin
      wcnt++;
    end
    t++;
  endfunction

  // Load active copies at the end of the period cycle
  virtual function void clock_edge(const ref kpc_snap_t s);
    if (period_now && !in_reset) begin
      bit tb_load = tb_dirty && (s.cycle >= tb_write_cycle + recip_latency);
      periods++;
      last_period_cycle = s.cycle;
      if (tb_dirty && s.cycle + 3 >= tb_write_cycle + recip_latency && s.cycle <= tb_write_cycle + recip_latency + 3)
        info($sformatf("cycle %0d: timebase write %0d cycles before the boundary, load is uncertain",
                       s.cycle, int'(s.cycle - tb_write_cycle)));
      foreach (act[a]) begin
        if (!shadow[a]) continue;
        if (a == RegWindowCycles || a == RegPeriodWindows || a == RegBucketWindows) begin
          if (tb_load) act[a] = cur[a];
        end else begin
          act[a] = cur[a];
        end
      end
      foreach (act[a]) if (shadow[a]) refresh(a);
      if (tb_load) begin
        tb_dirty = 1'b0;
        win = act[RegWindowCycles];
        per = act[RegPeriodWindows];
        wcnt = 0;
        pcnt = 0;
      end
    end
  endfunction

  // Accepted write, merged by byte strobes
  virtual function void write_edge(axi_access_t acc);
    logic [15:0] a = {acc.addr[15:2], 2'b00};
    logic [31:0] bytes = {{8{acc.strb[3]}}, {8{acc.strb[2]}}, {8{acc.strb[1]}}, {8{acc.strb[0]}}};
    if (in_reset || !cur.exists(a)) return;
    if (a == RegIrqStatus) return;
    cur[a] = ((cur[a] & ~bytes) | (acc.data & bytes)) & mask[a];
    refresh(a);
    if (a == RegWindowCycles || a == RegPeriodWindows || a == RegBucketWindows) begin
      tb_dirty = 1'b1;
      tb_write_cycle = acc.hs_cycle + 2;
    end
  endfunction
endclass
