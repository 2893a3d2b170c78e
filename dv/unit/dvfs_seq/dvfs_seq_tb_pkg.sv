// DVFS sequencer testbench classes

package dvfs_seq_tb_pkg;

  localparam int NumRatios = 64;
  localparam int TopRatio = NumRatios - 1;
  localparam int AgeMax = 65535;

  typedef enum int {
    SyncVtop,
    SyncFboot,
    SyncSettle,
    SyncRun
  } sync_e;

  // Four-phase responder for a regulator or a clock generator. With at_once
  // set it raises the acknowledge in the first cycle it sees the request and
  // lowers it in the first cycle it sees the request low.
  class hs_device;
    string name;
    int value;
    int pend_value;
    bit pending;
    bit ack;
    int phase;
    int count;
    int min_rise;
    int max_rise;
    int max_fall;
    bit silent;
    int acks;
    bit finish_dropped;
    bit dropped;
    bit late_fell;
    int late_acks;
    bit at_once;
    int first_cycle_acks;
    int first_cycle_releases;

    function new(string name, int value, int max_rise, int max_fall);
      this.name = name;
      this.value = value;
      this.max_rise = max_rise;
      this.max_fall = max_fall;
      pending = 0;
      ack = 0;
      phase = 0;
      silent = 0;
      acks = 0;
      min_rise = 0;
      finish_dropped = 0;
      dropped = 0;
      late_fell = 0;
      late_acks = 0;
      at_once = 0;
      first_cycle_acks = 0;
      first_cycle_releases = 0;
    endfunction

    // Advance one cycle with the request seen in this cycle
    function void step(bit req, int req_value);
      late_fell = 0;
      case (phase)
        0: begin
          if (req) begin
            pend_value = req_value;
            pending = 1;
            count = at_once ? 0 : $urandom_range(max_rise, min_rise);
            phase = 1;
            // Answer in the first cycle of the request
            if (at_once && !silent) begin
              acknowledge();
              first_cycle_acks++;
            end
          end
        end
        1: begin
          if (!req && !dropped) begin
            // A request dropped without ack comes from a block reset. The
            // device either finishes and acknowledges it late, or abandons it
            // having reached the new value or not.
            if (finish_dropped) begin
              dropped = 1;
            end else begin
              if ($urandom_range(1, 0) == 1) value = pend_value;
              pending = 0;
              phase   = 0;
            end
          end
          if (phase == 1 && (req || dropped) && !silent) begin
            if (count == 0) acknowledge();
            else count--;
          end
        end
        2: begin
          if (!req && at_once) begin
            release_ack();
            first_cycle_releases++;
          end else if (!req) begin
            count = $urandom_range(max_fall, 0);
            phase = 3;
            if (count == 0) release_ack();
          end
        end
        default: begin
          if (count == 0) release_ack();
          else count--;
        end
      endcase
    endfunction

    function void acknowledge();
      ack = 1;
      value = pend_value;
      pending = 0;
      acks++;
      if (dropped) late_acks++;
      phase = 2;
    endfunction

    function void release_ack();
      ack = 0;
      phase = 0;
      late_fell = dropped;
      dropped = 0;
    endfunction
  endclass

  // Inputs of one domain in one cycle
  typedef struct {
    bit floor_req;
    bit warn;
    bit stretch;
    bit peak;
    int therm_ceil;
    int therm_floor;
  } dom_in_t;

  // Spec reference of one domain sequencer
  class seq_ref;
    int dom;
    int boot;
    int ratio;
    int vcode;
    int pi_req;
    sync_e sync;
    bit rel_v;
    bit rel_f;
    bit settle_v;
    bit settle_f;
    int quiet_v;
    int quiet_f;
    int age_v;
    int age_f;
    bit open_v;
    bit open_f;
    bit peak_acc;
    bit peak_last;
    bit exp_launch_v;
    bit exp_launch_f;
    int exp_code;
    int exp_ratio;
    bit exp_held;

    function new(int dom, int boot);
      this.dom  = dom;
      this.boot = boot;
      reset();
    endfunction

    function void reset();
      ratio = boot;
      vcode = 255;
      pi_req = boot;
      sync = SyncVtop;
      rel_v = 0;
      rel_f = 0;
      settle_v = 1;
      settle_f = 1;
      quiet_v = 0;
      quiet_f = 0;
      age_v = 0;
      age_f = 0;
      open_v = 0;
      open_f = 0;
      peak_acc = 0;
      peak_last = 0;
      exp_launch_v = 0;
      exp_launch_f = 0;
      exp_held = 0;
    endfunction

    static function int need(int table_min, int guard);
      int sum = table_min + guard;
      return (sum > 255) ? 255 : sum;
    endfunction

    // Cycles with the acknowledge low that end the settle after reset
    static function int settle_len(int hs_timeout);
      return (hs_timeout == 0) ? 1 : hs_timeout;
    endfunction

    function int target(dom_in_t in);
      if (in.floor_req) return in.therm_floor;
      if (in.warn && in.therm_ceil < pi_req) return in.therm_ceil;
      return pi_req;
    endfunction

    function bit peak_hold(dom_in_t in);
      return in.peak || peak_acc || peak_last;
    endfunction

    // Advance the state over the clock edge that ends a cycle
    function void advance(bit req_v, int code_v, bit ack_v, bit req_f, int ratio_f, bit lock_f,
                          bit ratio_valid, int pi_ratio, bit period, dom_in_t in, int hs_timeout);
      if (settle_v && !ack_v && quiet_v + 1 >= settle_len(hs_timeout)) settle_v = 0;
      if (settle_f && !lock_f && quiet_f + 1 >= settle_len(hs_timeout)) settle_f = 0;
      quiet_v = ack_v ? 0 : (quiet_v < AgeMax) ? quiet_v + 1 : AgeMax;
      quiet_f = lock_f ? 0 : (quiet_f < AgeMax) ? quiet_f + 1 : AgeMax;
      if (sync == SyncVtop && req_v && ack_v) sync = SyncFboot;
      else if (sync == SyncFboot && req_f && lock_f) sync = SyncSettle;
      else if (sync == SyncSettle && req_v && ack_v) sync = SyncRun;
      if (req_v && ack_v) vcode = code_v;
      if (req_f && lock_f) ratio = ratio_f;
      if (ratio_valid) pi_req = pi_ratio;
      if (period) begin
        peak_last = peak_acc || in.peak;
        peak_acc  = 0;
      end else if (in.peak) begin
        peak_acc = 1;
      end
    endfunction

    // Compute the open phases and ages of a new cycle
    function void channels(bit req_v, bit req_f, bit prev_req_v, bit prev_req_f, bit prev_ack_v,
                           bit prev_lock_f);
      bit was_open_v = open_v;
      bit was_open_f = open_f;
      rel_v  = !req_v && (prev_req_v || rel_v) && prev_ack_v;
      rel_f  = !req_f && (prev_req_f || rel_f) && prev_lock_f;
      open_v = req_v || rel_v;
      open_f = req_f || rel_f;
      age_v  = !open_v ? 0 : !was_open_v ? 0 : (age_v < AgeMax) ? age_v + 1 : AgeMax;
      age_f  = !open_f ? 0 : !was_open_f ? 0 : (age_f < AgeMax) ? age_f + 1 : AgeMax;
    endfunction

    function bit timeout(int hs_timeout);
      if (hs_timeout == 0) return 0;
      return (open_v && age_v >= hs_timeout) || (open_f && age_f >= hs_timeout);
    endfunction

    // Code the programmed table needs before it becomes active
    function int raise_code(int vf_prog[NumRatios], int guard);
      return need(vf_prog[(sync == SyncFboot) ? TopRatio : ratio], guard);
    endfunction

    function bit raise_low(int vf_prog[NumRatios], int guard);
      return (sync != SyncVtop) && (vcode < raise_code(vf_prog, guard));
    endfunction

    // Decide the launch of this cycle from the decision rules. The rules use
    // the active table, the raise before a table switch the programmed one.
    function void decide(bit launch_en, bit ack_v, bit lock_f, dom_in_t in, int vf_min[NumRatios],
                         int vf_prog[NumRatios], bit raise, int guard);
      bit free_v = !settle_v && !open_v && !ack_v;
      bit free_f = !settle_f && !open_f && !lock_f;
      int t = target(in);
      int need_r = need(vf_min[ratio], guard);
      int need_t = need(vf_min[t], guard);
      int need_top = need(vf_min[TopRatio], guard);
      bit raise_ok = (t > ratio) && !peak_hold(in);
      bit low = raise_low(vf_prog, guard);
      exp_launch_v = 0;
      exp_launch_f = 0;
      exp_held = (t < pi_req) || ((t > ratio) && (in.stretch || peak_hold(in)));
      if (!launch_en) return;
      if (in.floor_req && free_f && ((sync == SyncFboot && vcode >= need_top && !(raise && low)) ||
          ((sync == SyncSettle || sync == SyncRun) && in.therm_floor < ratio))) begin
        exp_launch_f = 1;
        exp_ratio = in.therm_floor;
      end else if (free_v && free_f && raise) begin
        if (low) begin
          exp_launch_v = 1;
          exp_code = raise_code(vf_prog, guard);
        end
      end else if (free_v && free_f) begin
        case (sync)
          SyncVtop: begin
            exp_launch_v = 1;
            exp_code = need_top;
          end
          SyncFboot: begin
            if (vcode < need_top) begin
              exp_launch_v = 1;
              exp_code = need_top;
            end else begin
              exp_launch_f = 1;
              exp_ratio = boot;
            end
          end
          SyncSettle: begin
            exp_launch_v = 1;
            exp_code = need_r;
          end
          default: begin
            if (vcode < need_r) begin
              exp_launch_v = 1;
              exp_code = need_r;
            end else if (raise_ok && vcode < need_t) begin
              exp_launch_v = 1;
              exp_code = need_t;
            end else if (raise_ok && !in.stretch) begin
              exp_launch_f = 1;
              exp_ratio = t;
            end else if (t < ratio) begin
              exp_launch_f = 1;
              exp_ratio = t;
            end else if (t == ratio && vcode > need_r) begin
              exp_launch_v = 1;
              exp_code = need_r;
            end
          end
        endcase
      end
    endfunction
  endclass

endpackage
