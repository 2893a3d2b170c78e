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
  // Guaranteed claims first, cut by a common fraction when they do not fit,
  // then weighted max-min over unmet demand, then the rest by weight. Shares
  // are whole LSB, and the primary takes S minus the grant.
  static function kpc_split_out_t split(kpc_split_in_t in);
    kpc_split_out_t out;
    longint s = in.socket;
    longint gp = in.guar_primary;
    longint gs = in.guar_secondary;
    longint up = (in.demand_primary > gp) ? in.demand_primary - gp : 0;
    longint us = (in.demand_secondary > gs) ? in.demand_secondary - gs : 0;
    longint wp = longint'(in.weight_primary);
    longint ws = longint'(in.weight_secondary);
    longint rest, share_p, share_s, left, grant;

    // Two weights of 0 count as 1 and 1
    if (wp == 0 && ws == 0) begin
      wp = 1;
      ws = 1;
    end

    // Cut both guarantees by a common fraction when they do not fit. The
    // specification leaves the rounding of this fraction open, so it is
    // rounded down like the weighted share.
    out.oversub = (gp + gs > s);
    if (out.oversub) begin
      grant = (s * gs) / (gp + gs);
      out.grant = real'(grant);
      out.primary = real'(s - grant);
      return out;
    end

    // Share what is left over unmet demand
    rest = s - gp - gs;
    water_fill(rest, up, us, wp, ws, share_p, share_s);

    // Split what both demands leave by the same weights
    left = rest - share_p - share_s;
    share_s += weighted_share(left, wp, ws);

    grant = gs + share_s;
    out.grant = real'(grant);
    out.primary = real'(s - grant);
    return out;
  endfunction

  // The secondary's share of an amount, rounded down
  static function longint weighted_share(longint amount, longint wp, longint ws);
    if (amount <= 0) return 0;
    return (amount * ws) / (wp + ws);
  endfunction

  // Share a budget weighted max-min. A die whose weighted share covers its
  // unmet demand takes that demand, and the other die takes the rest up to
  // its own. A die of weight 0 has a share of 0 and takes what the other leaves.
  static function void water_fill(longint budget, longint up, longint us, longint wp, longint ws,
                                  output longint ap, output longint as);
    longint sec, pri;
    ap = 0;
    as = 0;
    if (budget <= 0) return;

    // Both demands fit
    if (up + us <= budget) begin
      ap = up;
      as = us;
      return;
    end

    // Weighted shares, the primary taking the remainder
    sec = weighted_share(budget, wp, ws);
    pri = budget - sec;
    if (pri >= up) begin
      ap = up;
      as = budget - up;
    end else if (sec >= us) begin
      as = us;
      ap = budget - us;
    end else begin
      ap = pri;
      as = sec;
    end
  endfunction

  static function string image(kpc_split_in_t in);
    return $sformatf("S %0.3f W, primary claims %0.3f/%0.3f W, secondary claims %0.3f/%0.3f W, weights %0d/%0d",
                     watts(in.socket), watts(in.guar_primary), watts(in.demand_primary),
                     watts(in.guar_secondary), watts(in.demand_secondary), in.weight_primary,
                     in.weight_secondary);
  endfunction
endclass
