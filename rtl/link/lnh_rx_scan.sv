module lnh_rx_scan
  import lnh_pkg::*;
#(
    parameter  int unsigned LANES  = LNH_LANES,
    localparam int unsigned Slots  = LANES + 3,
    localparam int unsigned CountW = $clog2(Slots + 1),
    localparam int unsigned PosW   = CountW + 2,
    localparam int unsigned SkipW  = 12
) (
    input  lnh_kind_e [    Slots-1:0]           kind_i,
    input  logic      [   CountW-1:0]           count_i,
    input  logic                                hdr_i,
    input  logic                                replica_i,
    input  logic                                lcmd_i,
    input  logic                                skip_i,
    input  logic      [     PosW-1:0]           index_i,
    input  logic                                dph_start_i,
    input  logic      [    SkipW-1:0]           skip_left_i,
    input  logic                                owed_i,
    input  logic                                owed_skip_i,
    input  logic      [LNH_LEN_W-1:0]           owed_len_i,
    output logic                                item_done_o,
    output logic      [     PosW-1:0]           item_left_o,
    output logic      [     PosW-1:0]           front_end_o,
    output logic                                hunt_front_o,
    output logic      [          1:0]           found_o,
    output lnh_kind_e [          1:0]           kind_o,
    output logic      [          1:0][PosW-1:0] from_o,
    output logic      [          1:0][PosW-1:0] after_o,
    output logic      [          1:0][PosW-1:0] limit_o,
    output logic                                first_cut_o,
    output logic                                first_bare_o,
    output logic      [     PosW-1:0]           end_o
);

  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned SetLen = 4;
  localparam int unsigned HdrBytes = 16;
  localparam int unsigned WordBytes = 4;

  function automatic logic three_of_four(logic a, logic b, logic c, logic d);
    return (a && b && c) || (a && b && d) || (a && c && d) || (b && c && d);
  endfunction

  function automatic logic [PosW-1:0] min_pos(logic [PosW-1:0] a, logic [PosW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [PosW-1:0] max_pos(logic [PosW-1:0] a, logic [PosW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [PosW-1:0] item_end(lnh_kind_e kind, logic [PosW-1:0] after,
                                               logic [PosW-1:0] avail);
    if (kind inside {LNH_K_SHP, LNH_K_DPHP}) return avail;
    if (kind == LNH_K_SLC) return min_pos(after + PosW'(WordBytes), avail);
    return after;
  endfunction

  // framing sets at the first LANES offsets

  localparam lnh_kind_e Leads[6] = '{
      LNH_K_SHP,
      LNH_K_DPHP,
      LNH_K_SDP,
      LNH_K_END,
      LNH_K_EDB,
      LNH_K_SLC
  };

  logic [LANES-1:0] offset_hit;
  lnh_kind_e [LANES-1:0] offset_kind;
  logic [PosW-1:0] count_pos;
  logic [PosW-1:0] safe_pos;

  always_comb begin
    for (int offset = 0; offset < LANES; offset++) begin
      offset_hit[offset]  = 1'b0;
      offset_kind[offset] = LNH_K_DATA;
      for (int lead = 0; lead < 6; lead++) begin
        if ((offset + SetLen <= int'(count_i)) && three_of_four(
                kind_i[offset] == Leads[lead],
                kind_i[offset+1] == Leads[lead],
                kind_i[offset+2] == Leads[lead],
                kind_i[offset+3] == LNH_K_EPF
            )) begin
          offset_hit[offset]  = 1'b1;
          offset_kind[offset] = Leads[lead];
        end
      end
    end

    // with no set found, a set could still start in the last three symbols
    count_pos = PosW'(count_i);
    if (count_pos > PosW'(LANES + 3)) safe_pos = PosW'(LANES);
    else if (count_pos > PosW'(3)) safe_pos = count_pos - PosW'(3);
    else safe_pos = '0;
  end

  // The buffer shift closes the loop through this cycle's consumption, so the positions are found here from
  // registers and set flags in parallel, and the parser works out the effects after.

  logic item_busy;
  logic item_record;
  logic [LANES-1:0] from_found;
  logic [LANES-1:0][PosW-1:0] from_pos;
  logic [1:0][PosW-1:0] set_pos;
  logic first_skip;
  logic [SkipW-1:0] first_skip_bytes;

  always_comb begin
    item_busy = hdr_i || replica_i || lcmd_i || skip_i;
    if (hdr_i) item_left_o = PosW'(HdrBytes) - index_i + (dph_start_i ? PosW'(WordBytes) : '0);
    else if (replica_i || lcmd_i) item_left_o = PosW'(WordBytes) - index_i;
    else item_left_o = '0;
    if (skip_i) item_done_o = (skip_left_i <= SkipW'(count_i));
    else item_done_o = item_busy && (item_left_o <= count_pos);
    item_record = item_done_o && (hdr_i || replica_i);
    if (!item_busy) front_end_o = '0;
    else if (!item_done_o) front_end_o = count_pos;
    else if (skip_i) front_end_o = PosW'(skip_left_i);
    else front_end_o = item_left_o;

    // first set at or after each offset
    for (int from = 0; from < LANES; from ++) begin
      from_found[from] = 1'b0;
      from_pos[from]   = '0;
      for (int offset = LANES - 1; offset >= from; offset--) begin
        if (offset_hit[offset]) begin
          from_found[from] = 1'b1;
          from_pos[from]   = PosW'(offset);
        end
      end
    end

    // the first round hunts after the item in progress, the second after a set that nothing follows
    hunt_front_o = !item_busy || item_done_o;
    from_o[0] = front_end_o;
    found_o[0] = hunt_front_o && (front_end_o < PosW'(LANES)) && from_found[front_end_o[LaneW-1:0]];
    set_pos[0] = from_pos[front_end_o[LaneW-1:0]];
    kind_o[0] = offset_kind[set_pos[0][LaneW-1:0]];
    after_o[0] = set_pos[0] + PosW'(SetLen);

    // after a record in this cycle the owed stream is decided late, so its sdp ends the cycle
    first_cut_o = (kind_o[0] == LNH_K_SDP) && item_record;
    first_skip = (kind_o[0] == LNH_K_SDP) && owed_i && owed_skip_i && !item_record;
    first_bare_o = ((kind_o[0] == LNH_K_SDP) && !first_skip && !first_cut_o) ||
        (kind_o[0] inside {LNH_K_END, LNH_K_EDB});
    first_skip_bytes = SkipW'(owed_len_i) + SkipW'(4);

    from_o[1] = after_o[0];
    found_o[1] = found_o[0] && first_bare_o && (after_o[0] < PosW'(LANES)) &&
        from_found[after_o[0][LaneW-1:0]];
    set_pos[1] = from_pos[after_o[0][LaneW-1:0]];
    kind_o[1] = offset_kind[set_pos[1][LaneW-1:0]];
    after_o[1] = set_pos[1] + PosW'(SetLen);

    // data ahead of a set, or up to where a set could still start
    for (int round = 0; round < 2; round++) begin
      limit_o[round] = found_o[round] ? set_pos[round] : max_pos(from_o[round], safe_pos);
    end

    if (!hunt_front_o) begin
      end_o = front_end_o;
    end else if (!found_o[0]) begin
      end_o = limit_o[0];
    end else if (first_cut_o) begin
      end_o = after_o[0];
    end else if (first_skip) begin
      if (first_skip_bytes < SkipW'(count_pos - after_o[0])) begin
        end_o = after_o[0] + PosW'(first_skip_bytes);
      end else begin
        end_o = count_pos;
      end
    end else if (!first_bare_o) begin
      end_o = item_end(kind_o[0], after_o[0], count_pos);
    end else if (found_o[1]) begin
      end_o = item_end(kind_o[1], after_o[1], count_pos);
    end else begin
      end_o = limit_o[1];
    end
  end

endmodule
