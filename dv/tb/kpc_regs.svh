// Register addresses and fields

// Global block
localparam logic [15:0] RegId              = 16'h0000;
localparam logic [15:0] RegCtrl            = 16'h0004;
localparam logic [15:0] RegMode            = 16'h0008;
localparam logic [15:0] RegStatus          = 16'h000C;
localparam logic [15:0] RegWindowCycles    = 16'h0010;
localparam logic [15:0] RegPeriodWindows   = 16'h0014;
localparam logic [15:0] RegBucketWindows   = 16'h0018;
localparam logic [15:0] RegPeriodRecip     = 16'h001C;
localparam logic [15:0] RegSocketLimit     = 16'h0020;
localparam logic [15:0] RegKp              = 16'h0024;
localparam logic [15:0] RegKi              = 16'h0028;
localparam logic [15:0] RegGainShift       = 16'h002C;
localparam logic [15:0] RegRatioLimits     = 16'h0030;
localparam logic [15:0] RegGuardMargin     = 16'h0034;
localparam logic [15:0] RegVfGuard         = 16'h0038;
localparam logic [15:0] RegHsTimeout       = 16'h003C;
localparam logic [15:0] RegDroopDisp       = 16'h0040;
localparam logic [15:0] RegRampInterval    = 16'h0044;
localparam logic [15:0] RegStaggerInterval = 16'h0048;
localparam logic [15:0] RegDispatchLevels  = 16'h004C;
localparam logic [15:0] RegIdleThr         = 16'h0050;
localparam logic [15:0] RegWeightShift     = 16'h0054;
localparam logic [15:0] RegHeadroom        = 16'h0058;
localparam logic [15:0] RegThermHyst       = 16'h005C;
localparam logic [15:0] RegSensorRange     = 16'h0060;
localparam logic [15:0] RegStuck           = 16'h0064;
localparam logic [15:0] RegPeakHyst        = 16'h0068;
localparam logic [15:0] RegSustWindow      = 16'h006C;
localparam logic [15:0] RegIrqStatus       = 16'h0070;
localparam logic [15:0] RegIrqEn           = 16'h0074;
localparam logic [15:0] RegSocketPwr       = 16'h0078;
localparam logic [15:0] RegSensorWarn      = 16'h007C;
localparam logic [15:0] RegSensorTrip      = 16'h0080;
localparam logic [15:0] RegSensorFault     = 16'h0084;
localparam logic [15:0] RegOverrun         = 16'h0088;
localparam logic [15:0] RegPredShift       = 16'h008C;
localparam logic [15:0] RegPredMask        = 16'h0090;
localparam logic [15:0] RegPredDisp        = 16'h0094;
localparam logic [15:0] RegReleaseStagger  = 16'h0098;

// Exchange registers of the global block
localparam logic [15:0] RegD2dRole            = 16'h00A0;
localparam logic [15:0] RegD2dWeights         = 16'h00A4;
localparam logic [15:0] RegD2dPeerReserve     = 16'h00A8;
localparam logic [15:0] RegD2dUncappedDraw    = 16'h00AC;
localparam logic [15:0] RegD2dGrantStep       = 16'h00B0;
localparam logic [15:0] RegD2dResendInterval  = 16'h00B4;
localparam logic [15:0] RegD2dSilentCount     = 16'h00B8;
localparam logic [15:0] RegD2dReservation     = 16'h00BC;
localparam logic [15:0] RegD2dHolding         = 16'h00C0;
localparam logic [15:0] RegD2dGrant           = 16'h00C4;
localparam logic [15:0] RegD2dPeerGuarantee   = 16'h00C8;
localparam logic [15:0] RegD2dPeerDemand      = 16'h00CC;
localparam logic [15:0] RegD2dStatus          = 16'h00D0;

// D2D_ROLE values, D2D_WEIGHTS, D2D_GRANT and D2D_STATUS fields
localparam int unsigned D2dRoleStandalone        = 0;
localparam int unsigned D2dRolePrimary           = 1;
localparam int unsigned D2dRoleSecondary         = 2;
localparam int unsigned D2dWeightPrimary         = 0;
localparam int unsigned D2dWeightSecondary       = 8;
localparam int unsigned D2dGrantTag              = 24;
localparam int unsigned D2dGrantOutstanding      = 31;
localparam int unsigned D2dStatusRole            = 0;
localparam int unsigned D2dStatusLinkUp          = 2;
localparam int unsigned D2dStatusPeerValid       = 3;
localparam int unsigned D2dStatusOutstanding     = 4;
localparam int unsigned D2dStatusOversub         = 5;

// CTRL fields
localparam int unsigned CtrlDroopEn = 0;
localparam int unsigned CtrlCapEn   = 1;
localparam int unsigned CtrlDvfsEn  = 2;
localparam int unsigned CtrlGuardEn = 3;

// MODE fields
localparam int unsigned ModePredEn = 12;

// STATUS fields
localparam int unsigned StatusAllocBusy     = 0;
localparam int unsigned StatusPiBusy        = 1;
localparam int unsigned StatusDvfsActive    = 2;
localparam int unsigned StatusProchot       = 3;
localparam int unsigned StatusSocketOversub = 4;
localparam int unsigned StatusVfOk          = 5;
localparam int unsigned StatusTbPending     = 6;

// Domain block, offsets from the domain base
localparam logic [15:0] DomBase      = 16'h0200;
localparam logic [15:0] DomStride    = 16'h0040;
localparam logic [15:0] DomHoldTime  = 16'h00;
localparam logic [15:0] DomPropCeil  = 16'h04;
localparam logic [15:0] DomDroopThr  = 16'h08;
localparam logic [15:0] DomThermRatio = 16'h0C;
localparam logic [15:0] DomPeakLimit = 16'h10;
localparam logic [15:0] DomSustLimit = 16'h14;
localparam logic [15:0] DomCapMin    = 16'h18;
localparam logic [15:0] DomCapMax    = 16'h1C;
localparam logic [15:0] DomState     = 16'h20;
localparam logic [15:0] DomReqRatio  = 16'h24;
localparam logic [15:0] DomFlags     = 16'h28;
localparam logic [15:0] DomCap       = 16'h2C;
localparam logic [15:0] DomCurrent   = 16'h30;
localparam logic [15:0] DomPower     = 16'h34;
localparam logic [15:0] DomBootVcode = 16'h38;
localparam logic [15:0] DomPred      = 16'h3C;

// Tables
localparam logic [15:0] SensorBase    = 16'h0100;
localparam logic [15:0] CoreMapBase   = 16'h0400;
localparam logic [15:0] CoreEstBase   = 16'h0480;
localparam logic [15:0] CoreBudgetBase = 16'h0500;
localparam logic [15:0] CoreGuardBase = 16'h0580;
localparam logic [15:0] WeightBase    = 16'h0600;
localparam logic [15:0] VfMinBase     = 16'h0700;
localparam logic [15:0] LeakBase      = 16'h0800;
localparam logic [15:0] BaselineBase  = 16'h0A00;
localparam logic [15:0] CounterBase   = 16'h0C00;

// Partition page, offsets from the page base
localparam logic [15:0] PartBase      = 16'h8000;
localparam logic [15:0] PartStride    = 16'h1000;
localparam logic [15:0] PartDemand    = 16'h000;
localparam logic [15:0] PartWeight    = 16'h004;
localparam logic [15:0] PartGuarantee = 16'h008;
localparam logic [15:0] PartCap       = 16'h00C;
localparam logic [15:0] PartRank      = 16'h010;
localparam logic [15:0] PartBudget    = 16'h014;
localparam logic [15:0] PartAvgPwr    = 16'h018;
localparam logic [15:0] PartRatio     = 16'h01C;
localparam logic [15:0] PartEnergyLo  = 16'h020;
localparam logic [15:0] PartEnergyHi  = 16'h024;

// Telemetry counter indices
localparam int unsigned CntStretch  = 0;
localparam int unsigned CntDispLow  = 32;
localparam int unsigned CntDroopEvt = 64;
localparam int unsigned CntThermDom = 96;
localparam int unsigned CntPeakDom  = 104;
localparam int unsigned CntPredEvt  = 112;
localparam int unsigned CntPredDom  = 120;
localparam int unsigned CntGrantSent = 128;
localparam int unsigned CntResend    = 129;
localparam int unsigned CntReportRx  = 130;
localparam int unsigned CntLinkDown  = 131;
localparam int unsigned CntCount     = 132;

// ID register value
localparam logic [31:0] KpcIdValue = 32'h4B50_4301;

// Compute instance addresses
function automatic logic [15:0] dom_addr(int unsigned d, logic [15:0] offset);
  return 16'(DomBase + DomStride * d + offset);
endfunction

function automatic logic [15:0] sensor_addr(int unsigned s);
  return 16'(SensorBase + 4 * s);
endfunction

function automatic logic [15:0] core_map_addr(int unsigned c);
  return 16'(CoreMapBase + 4 * c);
endfunction

function automatic logic [15:0] weight_addr(int unsigned e);
  return 16'(WeightBase + 4 * e);
endfunction

function automatic logic [15:0] vf_addr(int unsigned r);
  return 16'(VfMinBase + 4 * r);
endfunction

function automatic logic [15:0] leak_addr(int unsigned v, int unsigned t);
  return 16'(LeakBase + 4 * (8 * v + t));
endfunction

function automatic logic [15:0] baseline_addr(int unsigned d, int unsigned i);
  return 16'(BaselineBase + 4 * (16 * d + i));
endfunction

function automatic logic [15:0] counter_addr(int unsigned i);
  return 16'(CounterBase + 4 * i);
endfunction

function automatic logic [15:0] part_addr(int unsigned p, logic [15:0] offset);
  return 16'(PartBase + PartStride * p + offset);
endfunction

// Reset value of a V/F table entry
function automatic logic [7:0] vf_reset(int unsigned r);
  return 8'(60 + 3 * r);
endfunction
