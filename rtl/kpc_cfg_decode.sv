// Register address decode and firewall

module kpc_cfg_decode
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    // Request
    input  map_addr_t   addr_i,
    input  requester_t  user_i,
    input  logic        write_i,
    // Active MODE.PARTS
    input  part_count_t parts_i,
    // Decoded address and verdict
    output map_decode_t dec_o,
    output logic        allowed_o
);

  localparam int unsigned NC = Cfg.NumCores;
  localparam int unsigned ND = Cfg.NumDomains;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned NS = Cfg.NumSensors;
  localparam int unsigned NE = Cfg.NumEvents;

  // Address bits of the instance within a block
  localparam int unsigned DomUnitLsb = $clog2(MapDomStride);
  localparam int unsigned CoreGroupLsb = $clog2(MapCoreStride);
  localparam int unsigned BaselineUnitLsb = $clog2(MapBaselineStride);
  localparam int unsigned PartUnitLsb = $clog2(MapPartStride);

  function automatic logic in_block(input map_addr_t addr, input map_addr_t base,
                                    input map_addr_t size);
    return (addr & ~(size - 1'b1)) == base;
  endfunction

  // Word of a byte offset below a stride
  function automatic map_addr_t word_of(input map_addr_t byte_offset, input map_addr_t stride);
    return (byte_offset & (stride - 1'b1)) >> MapByteW;
  endfunction

  // Decode the block, instance and word
  map_decode_t dec;
  map_addr_t   offset;

  always_comb begin
    dec    = '{block: BlkNone, default: '0};
    offset = '0;
    if (in_block(addr_i, MapPartBase, MapPartSize)) begin
      offset       = addr_i - MapPartBase;
      dec.block    = BlkPage;
      dec.unit     = map_unit_t'(offset >> PartUnitLsb);
      dec.word     = map_word_t'(word_of(offset, MapPartStride));
      dec.hit      = (32'(dec.unit) < NP) && (32'(word_of(offset, MapPartStride)) < MapPageWords);
      dec.writable = dec.word < map_word_t'(MapPageRwWords);
    end else if (in_block(addr_i, MapGlobBase, MapGlobSize)) begin
      offset = addr_i - MapGlobBase;
      dec.block = BlkGlob;
      dec.word = map_word_t'(word_of(offset, MapGlobSize));
      dec.hit = (dec.word < map_word_t'(MapGlobWords)) ||
          ((dec.word >= GwD2dRole) && (32'(dec.word) < 32'(GwD2dRole) + MapD2dWords));
      dec.writable = (!(dec.word inside {GwId, GwStatus, GwRecip}) && (dec.word < GwSocketPwr)) ||
          (dec.word inside {GwPredShift, GwPredMask, GwPredDisp, GwReleaseStagger}) ||
          ((dec.word >= GwD2dRole) && (32'(dec.word) < 32'(GwD2dRole) + MapD2dRwWords));
    end else if (in_block(addr_i, MapSensorBase, MapSensorSize)) begin
      offset       = addr_i - MapSensorBase;
      dec.block    = BlkSensor;
      dec.index    = map_index_t'(word_of(offset, MapSensorSize));
      dec.hit      = 32'(dec.index) < NS;
      dec.writable = 1'b1;
    end else if (in_block(addr_i, MapDomBase, MapDomSize)) begin
      offset       = addr_i - MapDomBase;
      dec.block    = BlkDom;
      dec.unit     = map_unit_t'(offset >> DomUnitLsb);
      dec.word     = map_word_t'(word_of(offset, MapDomStride));
      dec.hit      = (32'(dec.unit) < ND) && (dec.word < map_word_t'(MapDomWords));
      dec.writable = (dec.word < map_word_t'(MapDomRwWords)) || (dec.word >= DwBootVcode);
    end else if (in_block(addr_i, MapCoreBase, MapCoreSize)) begin
      offset       = addr_i - MapCoreBase;
      dec.block    = BlkCore;
      dec.unit     = map_unit_t'(offset >> CoreGroupLsb);
      dec.index    = map_index_t'(word_of(offset, MapCoreStride));
      dec.hit      = 32'(dec.index) < NC;
      dec.writable = dec.unit == map_unit_t'(CgMap);
    end else if (in_block(addr_i, MapWeightBase, MapWeightSize)) begin
      offset       = addr_i - MapWeightBase;
      dec.block    = BlkWeight;
      dec.index    = map_index_t'(word_of(offset, MapWeightSize));
      dec.hit      = 32'(dec.index) < NE;
      dec.writable = 1'b1;
    end else if (in_block(addr_i, MapVfBase, MapVfSize)) begin
      offset       = addr_i - MapVfBase;
      dec.block    = BlkVf;
      dec.index    = map_index_t'(word_of(offset, MapVfSize));
      dec.hit      = 1'b1;
      dec.writable = 1'b1;
    end else if (in_block(addr_i, MapLeakBase, MapLeakSize)) begin
      offset       = addr_i - MapLeakBase;
      dec.block    = BlkLeak;
      dec.index    = map_index_t'(word_of(offset, MapLeakSize));
      dec.hit      = 1'b1;
      dec.writable = 1'b1;
    end else if (in_block(addr_i, MapBaselineBase, MapBaselineSize)) begin
      offset       = addr_i - MapBaselineBase;
      dec.block    = BlkBase;
      dec.unit     = map_unit_t'(offset >> BaselineUnitLsb);
      dec.index    = map_index_t'(word_of(offset, MapBaselineStride));
      dec.hit      = 32'(dec.unit) < ND;
      dec.writable = 1'b1;
    end else if (in_block(addr_i, MapCounterBase, MapCounterSize)) begin
      offset       = addr_i - MapCounterBase;
      dec.block    = BlkCnt;
      dec.index    = map_index_t'(word_of(offset, MapCounterSize));
      dec.hit      = 32'(dec.index) < CounterCount;
      dec.writable = 1'b0;
    end
  end

  // Firewall: a partition in use reaches its own page and the ID register
  logic mgmt;
  logic part_ok;
  logic own_page;
  logic permitted;

  assign mgmt = user_i == RequesterMgmt;
  assign part_ok = (32'(user_i) < 32'(parts_i)) && (32'(user_i) < NP);
  assign own_page = (dec.block == BlkPage) && (32'(dec.unit) == 32'(user_i));

  always_comb begin
    if (mgmt) begin
      permitted = 1'b1;
    end else if (!part_ok) begin
      permitted = 1'b0;
    end else if (write_i) begin
      permitted = own_page && (dec.word inside {PwDemand, PwWeight});
    end else begin
      permitted = own_page || ((dec.block == BlkGlob) && (dec.word == GwId));
    end
  end

  assign dec_o     = dec;
  assign allowed_o = dec.hit && (dec.writable || !write_i) && permitted;

  // Keep lint quiet on the byte address bits
  logic unused_byte_bits;
  assign unused_byte_bits = ^addr_i[MapByteW-1:0];

  // Assertions
`ifndef SYNTHESIS
  always_comb begin
    if (dec.hit) begin
      a_hit_has_block : assert (dec.block != BlkNone);
    end
    if (allowed_o && !mgmt) begin
      a_partition_scope :
      assert (32'(user_i) < 32'(parts_i) && (own_page || (!write_i && dec.word == GwId)));
    end
    if (user_i > RequesterMgmt) begin
      a_refused_id : assert (!allowed_o);
    end
  end
`endif

endmodule
