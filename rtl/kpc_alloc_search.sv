// Partition water-level search

module kpc_alloc_search
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            start_i,
    input  pwr_t                            budget_i,
    input  shift_t                          shift_i,
    input  pwr_t         [Cfg.NumParts-1:0] claim_i,
    input  part_weight_t [Cfg.NumParts-1:0] weight_i,
    input  logic                            floor_i,
    input  shift_t                          claim_shift_i,
    output logic                            done_o,
    output logic                            fit_o,
    output logic                            grant_valid_o,
    output part_idx_t                       grant_idx_o,
    output pwr_t                            grant_o,
    output pwr_t                            remain_o,
    output eng_weight_t                     mul_a_o,
    output pwr_t                            mul_b_o,
    input  mul_prod_t                       mul_p_i
);

  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned IdxW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned LevelBits = 24;
  localparam int unsigned ProdW = MulW;
  localparam int unsigned AccW = PwrW + IdxW + 1;
  localparam int unsigned BitW = $clog2(LevelBits);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [LevelBits-1:0] level_t;
  typedef logic [AccW-1:0] acc_t;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StSearch,
    StGrant,
    StDone
  } state_e;

  state_e state_q;
  idx_t issue_idx_q;
  logic issuing_q;
  logic unbounded_q;
  level_t level_q;
  level_t trial_q;
  logic [BitW-1:0] bit_q;
  logic sweep_end;

  // Issue stage
  logic s1_valid_q;
  logic s1_last_q;
  idx_t s1_idx_q;
  pwr_t s1_claim_q;
  eng_weight_t s1_weight_q;

  // Product stage
  logic s2_valid_q;
  logic s2_last_q;
  idx_t s2_idx_q;
  pwr_t s2_claim_q;
  logic [ProdW-1:0] s2_prod_q;

  // Scale stage
  logic s3_valid_q;
  logic s3_last_q;
  idx_t s3_idx_q;
  pwr_t s3_claim_q;
  pwr_t s3_scaled_q;

  // Minimum stage
  logic s4_valid_q;
  logic s4_last_q;
  idx_t s4_idx_q;
  pwr_t s4_value_q;

  // Sum and grant stage
  acc_t acc_q;
  logic acc_last_q;
  pwr_t remain_q;
  logic fit_q;

  logic [ProdW-1:0] prod_shifted;
  logic [PwrW:0] remain_diff;

  // Issue one partition per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_last_q   <= 1'b0;
      s1_idx_q    <= '0;
      s1_claim_q  <= '0;
      s1_weight_q <= '0;
    end else begin
      s1_valid_q <= issuing_q && !clear_i;
      s1_last_q <= issuing_q && (issue_idx_q == idx_t'(NP - 1));
      s1_idx_q <= issue_idx_q;
      s1_claim_q <= claim_i[issue_idx_q];
      // Weigh the floor claims by themselves, cut to 16 significant bits
      s1_weight_q <= floor_i ? eng_weight_t'(claim_i[issue_idx_q] >> claim_shift_i) :
          eng_weight_t'(weight_i[issue_idx_q]);
    end
  end

  // Multiply weight by the trial level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_idx_q   <= '0;
      s2_claim_q <= '0;
      s2_prod_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !clear_i;
      s2_last_q  <= s1_last_q;
      s2_idx_q   <= s1_idx_q;
      s2_claim_q <= s1_claim_q;
      s2_prod_q  <= mul_p_i;
    end
  end

  // Scale the product and saturate to the claim width
  assign prod_shifted = s2_prod_q >> shift_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_last_q   <= 1'b0;
      s3_idx_q    <= '0;
      s3_claim_q  <= '0;
      s3_scaled_q <= '0;
    end else begin
      s3_valid_q  <= s2_valid_q && !clear_i;
      s3_last_q   <= s2_last_q;
      s3_idx_q    <= s2_idx_q;
      s3_claim_q  <= s2_claim_q;
      s3_scaled_q <= (|prod_shifted[ProdW-1:PwrW]) ? '1 : prod_shifted[PwrW-1:0];
    end
  end

  // Take the lesser of claim and weighted level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_last_q  <= 1'b0;
      s4_idx_q   <= '0;
      s4_value_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q && !clear_i;
      s4_last_q  <= s3_last_q;
      s4_idx_q   <= s3_idx_q;
      if (unbounded_q || (s3_claim_q <= s3_scaled_q)) begin
        s4_value_q <= s3_claim_q;
      end else begin
        s4_value_q <= s3_scaled_q;
      end
    end
  end

  // Sum a sweep, or grant through the remaining budget
  assign remain_diff = {1'b0, remain_q} - {1'b0, s4_value_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q      <= '0;
      acc_last_q <= 1'b0;
      remain_q   <= '0;
    end else begin
      acc_last_q <= s4_valid_q && s4_last_q && !clear_i;
      if (start_i) begin
        remain_q <= budget_i;
      end
      if (s4_valid_q) begin
        if (state_q == StGrant) begin
          remain_q <= remain_diff[PwrW] ? '0 : remain_diff[PwrW-1:0];
        end else if (s4_idx_q == '0) begin
          acc_q <= acc_t'(s4_value_q);
        end else begin
          acc_q <= acc_q + acc_t'(s4_value_q);
        end
      end
    end
  end

  assign sweep_end = acc_last_q;

  // Sequence the sweeps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      issue_idx_q <= '0;
      issuing_q   <= 1'b0;
      unbounded_q <= 1'b0;
      level_q     <= '0;
      trial_q     <= '0;
      bit_q       <= '0;
      fit_q       <= 1'b0;
    end else if (clear_i) begin
      state_q   <= StIdle;
      issuing_q <= 1'b0;
    end else begin
      if (issuing_q) begin
        issue_idx_q <= issue_idx_q + idx_t'(1);
        if (issue_idx_q == idx_t'(NP - 1)) begin
          issuing_q <= 1'b0;
        end
      end

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StCheck;
            issuing_q   <= 1'b1;
            issue_idx_q <= '0;
            unbounded_q <= 1'b1;
            level_q     <= '0;
            trial_q     <= '0;
          end
        end

        StCheck: begin
          if (sweep_end) begin
            issuing_q   <= 1'b1;
            issue_idx_q <= '0;
            if (acc_q <= acc_t'(budget_i)) begin
              fit_q   <= 1'b1;
              state_q <= StGrant;
            end else begin
              fit_q       <= 1'b0;
              unbounded_q <= 1'b0;
              bit_q       <= BitW'(LevelBits - 1);
              trial_q     <= level_t'(1) << (LevelBits - 1);
              state_q     <= StSearch;
            end
          end
        end

        StSearch: begin
          if (sweep_end) begin
            issuing_q   <= 1'b1;
            issue_idx_q <= '0;
            if (acc_q <= acc_t'(budget_i)) begin
              level_q <= trial_q;
            end
            if (bit_q == '0) begin
              if (acc_q > acc_t'(budget_i)) begin
                trial_q <= level_q;
              end
              state_q <= StGrant;
            end else begin
              bit_q <= bit_q - BitW'(1);
              if (acc_q <= acc_t'(budget_i)) begin
                trial_q <= trial_q | (level_t'(1) << (bit_q - BitW'(1)));
              end else begin
                trial_q <= level_q | (level_t'(1) << (bit_q - BitW'(1)));
              end
            end
          end
        end

        StGrant: begin
          if (sweep_end) begin
            state_q <= StDone;
          end
        end

        StDone: begin
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign done_o   = (state_q == StDone);
  assign fit_o    = fit_q;
  assign grant_valid_o = s4_valid_q && (state_q == StGrant);
  assign grant_idx_o = part_idx_t'(s4_idx_q);
  assign grant_o = remain_diff[PwrW] ? remain_q : s4_value_q;
  assign remain_o = remain_q;
  assign mul_a_o  = s1_weight_q;
  assign mul_b_o  = trial_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);

  a_grant_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s4_valid_q && state_q == StGrant) |-> ##1 remain_q <= $past(
      remain_q
  ));

  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StIdle |-> shift_i <= shift_t'(LevelBits));
`endif

endmodule
