// Reference split of the socket limit between two dies

// Power in watts from LSB
function automatic real watts(longint lsb);
  return real'(lsb) / 1024.0;
endfunction

// Inputs of one split, power in LSB
typedef struct {
  longint socket;
  longint guar_primary;
  longint demand_primary;
  longint guar_secondary;
  longint demand_secondary;
  int unsigned weight_primary;
  int unsigned weight_secondary;
} kpc_split_in_t;

typedef struct {
  real grant;       // the secondary's share
  real primary;     // the primary's share, S minus the grant
  bit  oversub;     // the guaranteed claims do not fit in S
} kpc_split_out_t;

class kpc_split_ref;
  // Exact split: guaranteed claims first, cut by a common fraction when they
  // do not fit, then weighted max-min over unmet demand, then the rest by weight
  static function kpc_split_out_t split(kpc_split_in_t in);
    kpc_split_out_t out;
    real s = real'(in.socket);
    real gp = real'(in.guar_primary);
    real gs = real'(in.guar_secondary);
    real up = (in.demand_primary > in.guar_primary) ? real'(in.demand_primary - in.guar_primary) : 0.0;
    real us = (in.demand_secondary > in.guar_secondary) ? real'(in.demand_secondary - in.guar_secondary) : 0.0;
    real wp = real'(in.weight_primary);
    real ws = real'(in.weight_secondary);
    real rest, share_p, share_s, left;

    out.oversub = (gp + gs > s);
    if (out.oversub) begin
      out.grant = (gp + gs > 0.0) ? s * gs / (gp + gs) : 0.0;
      out.primary = s - out.grant;
      return out;
    end

    // Weighted max-min over unmet demand
    rest = s - gp - gs;
    water_fill(rest, up, us, wp, ws, share_p, share_s);

    // Split what both demands leave by the same weights
    left = rest - share_p - share_s;
    if (left > 0.0) begin
      if (wp + ws > 0.0) share_s += left * ws / (wp + ws);
      else share_s += left / 2.0;
    end
    out.grant = gs + share_s;
    out.primary = s - out.grant;
    return out;
  endfunction

  // a_x = min(u_x, w_x * theta) with the largest theta whose sum fits in the budget
  static function void water_fill(real budget, real up, real us, real wp, real ws, output real ap, output real as);
    real theta;
    ap = 0.0;
    as = 0.0;
    if (budget <= 0.0) return;
    if ((wp > 0.0 ? up : 0.0) + (ws > 0.0 ? us : 0.0) <= budget) begin
      ap = (wp > 0.0) ? up : 0.0;
      as = (ws > 0.0) ? us : 0.0;
      return;
    end
    // Level at which the die with the smaller claim per weight is met
    if (wp > 0.0 && ws > 0.0 && up / wp <= us / ws) begin
      theta = budget / (wp + ws);
      if (wp * theta >= up) begin
        ap = up;
        as = budget - up;
      end else begin
        ap = wp * theta;
        as = ws * theta;
      end
    end else if (wp > 0.0 && ws > 0.0) begin
      theta = budget / (wp + ws);
      if (ws * theta >= us) begin
        as = us;
        ap = budget - us;
      end else begin
        ap = wp * theta;
        as = ws * theta;
      end
    end else if (wp > 0.0) ap = (up < budget) ? up : budget;
    else if (ws > 0.0) as = (us < budget) ? us : budget;
  endfunction

  static function string image(kpc_split_in_t in);
    return $sformatf("S %0.3f W, primary claims %0.3f/%0.3f W, secondary claims %0.3f/%0.3f W, weights %0d/%0d",
                     watts(in.socket), watts(in.guar_primary), watts(in.demand_primary),
                     watts(in.guar_secondary), watts(in.demand_secondary), in.weight_primary,
                     in.weight_secondary);
  endfunction
endclass
