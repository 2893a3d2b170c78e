// Die-to-die sideband adapter model

// One message on the link
typedef struct {
  d2d_msg_t        msg;
  int unsigned     from;
  longint unsigned queued;   // first cycle of valid with this message, ready stalls before the transfer
  longint unsigned sent;
  longint unsigned due;
} kpc_link_msg_t;

// Observer of sent and delivered messages and of the link state
class kpc_link_observer extends kpc_scoreboard;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void sent(kpc_link_msg_t m);
  endfunction

  virtual function void delivered(kpc_link_msg_t m, longint unsigned cycle);
  endfunction

  virtual function void link_changed(bit up, longint unsigned cycle);
  endfunction
endclass

class kpc_link_model extends kpc_scoreboard;
  virtual kpc_tb_if vif[2];
  kpc_die_env       dies[2];
  kpc_link_observer observers[$];

  // Knobs
  int unsigned latency = 8;        // cycles from the transfer to delivery, at least 1
  int unsigned drop_pct = 0;       // chance in percent that a message is lost
  bit          mute[2];            // every message from the die is lost
  int unsigned ready_pct = 100;    // chance in percent that ready is high in a cycle
  int unsigned up_delay = 32;      // cycles from both dies out of reset to link-up
  bit          up_enable = 1'b1;   // cleared, the link stays down
  int unsigned noise_pct = 0;      // random messages into a die whose peer sends nothing
  int          noise_die = -1;

  // A message forced into a die with link-up in its first cycle after reset
  bit          inject_armed[2];
  d2d_msg_t    inject_msg[2];
  longint unsigned inject_cycle[2];

  // State
  bit              link_up = 1'b0;
  longint unsigned down_until = 0;
  longint unsigned both_released = 0;
  bit              released_both = 1'b0;
  kpc_link_msg_t   flight[2][$];   // index is the sending die
  longint unsigned now = 0;

  // Counts, index is the sending die
  int unsigned sent_count[2];
  int unsigned delivered_count[2];
  int unsigned dropped_count[2];
  int unsigned flushed_count[2];
  int unsigned falls = 0;
  int unsigned rises = 0;
  longint unsigned last_fall = 0;
  longint unsigned last_rise = 0;
  longint unsigned last_delivered_sent[2];

  // Transmit valid of the last cycle, to see when a message starts to wait
  bit              last_valid[2];
  d2d_msg_t        last_msg[2];
  longint unsigned valid_since[2];

  function new(virtual kpc_tb_if vif0, virtual kpc_tb_if vif1);
    super.new("link");
    vif[0] = vif0;
    vif[1] = vif1;
    foreach (sent_count[i]) begin
      sent_count[i] = 0;
      delivered_count[i] = 0;
      dropped_count[i] = 0;
      flushed_count[i] = 0;
      last_delivered_sent[i] = 0;
      last_valid[i] = 1'b0;
      last_msg[i] = '0;
      valid_since[i] = 0;
      inject_armed[i] = 1'b0;
      inject_cycle[i] = 0;
      mute[i] = 1'b0;
    end
  endfunction

  function void init();
    foreach (vif[i]) begin
      vif[i].d2d_rx = '0;
      vif[i].d2d_tx_rsp = '{ready: 1'b1};
    end
  endfunction

  // Take the link down at both ends for a number of cycles
  function void down(int unsigned cycles);
    down_until = now + cycles;
  endfunction

  // Transfers of the cycle that ends at this edge
  function void sample(longint unsigned cycle);
    now = cycle;
    foreach (vif[i]) begin
      d2d_tx_req_t req = vif[i].d2d_tx_req;
      bit ready = vif[i].d2d_tx_rsp.ready;
      kpc_link_msg_t m;
      if (!dies[i].quiet()) begin
        checks++;
        if ($isunknown(req.valid)) error($sformatf("die %0d: transmit valid unknown in cycle %0d", i, cycle));
      end
      if (req.valid === 1'b1 && (!last_valid[i] || req.msg != last_msg[i])) valid_since[i] = cycle;
      last_valid[i] = (req.valid === 1'b1) && !ready;
      last_msg[i] = req.msg;
      if (req.valid !== 1'b1 || !ready) continue;
      m.msg = req.msg;
      m.from = i;
      m.queued = valid_since[i];
      m.sent = cycle;
      m.due = cycle + ((latency == 0) ? 1 : latency);
      checks++;
      if (dies[i].quiet()) begin
        error($sformatf("die %0d sent a message in reset or in its first cycle after it (cycle %0d)", i, cycle));
        continue;
      end
      checks++;
      if (!vif[i].d2d_rx.link_up) begin
        error($sformatf("die %0d sent a message with its link down (cycle %0d)", i, cycle));
        continue;
      end
      sent_count[i]++;
      foreach (observers[k]) observers[k].sent(m);
      if (mute[i]) dropped_count[i]++;
      else if ($urandom_range(0, 99) < drop_pct) dropped_count[i]++;
      else flight[i].push_back(m);
    end
  endfunction

  // Link state, delivery and ready for the cycle that starts at this falling edge
  function void drive(longint unsigned cycle);
    bit want;
    if (!dies[0].in_reset() && !dies[1].in_reset()) begin
      if (!released_both) both_released = cycle;
      released_both = 1'b1;
    end else released_both = 1'b0;
    want = up_enable && released_both && cycle >= both_released + up_delay && cycle >= down_until;
    if (link_up && !want) begin
      // Every message in flight is lost when the link falls
      foreach (flight[i]) begin
        flushed_count[i] += flight[i].size();
        flight[i].delete();
      end
      falls++;
      last_fall = cycle;
      foreach (observers[k]) observers[k].link_changed(1'b0, cycle);
    end else if (!link_up && want) begin
      rises++;
      last_rise = cycle;
      foreach (observers[k]) observers[k].link_changed(1'b1, cycle);
    end
    link_up = want;

    foreach (vif[i]) begin
      int unsigned to = 1 - i;
      d2d_rx_t rx = '0;
      rx.link_up = link_up;
      if (link_up && flight[i].size() > 0 && flight[i][0].due <= cycle) begin
        kpc_link_msg_t m = flight[i].pop_front();
        // Check the model itself: in order, and nothing from before a fall
        checks++;
        if (m.sent < last_delivered_sent[i] || (falls > 0 && m.sent < last_fall))
          error($sformatf("link model delivered a message sent in cycle %0d out of order or across a fall", m.sent));
        last_delivered_sent[i] = m.sent;
        rx.valid = 1'b1;
        rx.msg = m.msg;
        delivered_count[i]++;
        foreach (observers[k]) observers[k].delivered(m, cycle);
      end else if (inject_armed[to] && dies[to].released_cycles == dies[to].rst_sync_stages) begin
        rx.link_up = 1'b1;
        rx.valid = 1'b1;
        rx.msg = inject_msg[to];
        inject_armed[to] = 1'b0;
        inject_cycle[to] = cycle;
      end else if (noise_die == int'(to) && $urandom_range(0, 99) < noise_pct) begin
        rx.link_up = 1'b1;
        rx.valid = 1'b1;
        rx.msg = d2d_msg_t'({$urandom, $urandom, $urandom});
      end else if (noise_die == int'(to)) begin
        rx.link_up = 1'($urandom_range(0, 1));
        rx.msg = d2d_msg_t'({$urandom, $urandom, $urandom});
      end
      vif[to].d2d_rx = rx;
      vif[i].d2d_tx_rsp.ready = ($urandom_range(0, 99) < ready_pct);
    end
  endfunction

  virtual function void report();
    super.report();
    foreach (sent_count[i])
      $display("link from die %0d: %0d sent, %0d delivered, %0d dropped, %0d flushed at %0d falls", i,
               sent_count[i], delivered_count[i], dropped_count[i], flushed_count[i], falls);
  endfunction
endclass
