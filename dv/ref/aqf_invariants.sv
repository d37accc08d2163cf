// Map, spare and valid-count invariants after a quiesce

// Access to the device models, given by the testbench
virtual class aqf_ref_backdoor;
  pure virtual function aqf_pkg::map_entry_t map_entry(longint unsigned lpn);
  pure virtual function bit nand_unit(aqf_pkg::pua_t pua, output longint unsigned token,
                                      output logic [31:0] lpn, output logic [47:0] seq);
endclass

class aqf_invariants;

  aqf_ref_model model;
  string        name;
  int           errors;
  string        failures[$];
  int           max_failures_printed;

  // Results of the last check
  longint       mapped;
  int           map_count[int];

  function new(aqf_ref_model model, string name = "invariants");
    this.model = model;
    this.name = name;
    max_failures_printed = 50;
  endfunction

  function void fail(string msg);
    errors++;
    failures.push_back(msg);
    if (errors <= max_failures_printed) $display("[%s] ERROR %s", name, msg);
  endfunction

  static function string pua_text(aqf_pkg::pua_t pua);
    return $sformatf("PUA 0x%0h (sb %0d page %0d die %0d plane %0d unit %0d)", pua,
                     pua.superblock, pua.page, pua.die, pua.plane, pua.unit);
  endfunction

  // Walk LPNs 0 to lpn_count-1 of the map. Every entry must agree with the
  // model, every mapped unit must hold its LPN, sequence number and token,
  // and no PUA may be named twice. The count of entries per superblock is
  // left in map_count for check_valid_counts.
  function void check_map(aqf_ref_backdoor backdoor, longint unsigned lpn_count);
    longint unsigned owner[longint unsigned];
    mapped = 0;
    map_count.delete();

    for (longint unsigned lpn = 0; lpn < lpn_count; lpn++) begin
      aqf_pkg::map_entry_t entry = backdoor.map_entry(lpn);
      aqf_ref_model::lpn_state_t state = model.lpn_state(lpn);
      aqf_pkg::pua_t pua;
      longint unsigned token;
      logic [31:0] spare_lpn;
      logic [47:0] spare_seq;

      // An LPN left undefined by a command that ended in internal error
      // may keep its old entry or take the new one
      if (state.kind == aqf_ref_model::UnitUndefined && !aqf_pkg::entry_is_pua(entry)) begin
        if (entry != aqf_pkg::MapUnmapped)
          fail($sformatf("LPN 0x%0h (undefined) has entry 0x%08h", lpn, entry));
        continue;
      end

      if (!aqf_pkg::entry_is_pua(entry)) begin
        if (entry == aqf_pkg::MapUnmapped) begin
          if (state.kind != aqf_ref_model::UnitUnmapped)
            fail($sformatf("LPN 0x%0h is unmapped in the map, expected %s", lpn,
                           state.kind.name()));
        end else if (state.kind != aqf_ref_model::UnitLost) begin
          fail($sformatf("LPN 0x%0h has entry 0x%08h (lost), expected %s", lpn, entry,
                         state.kind.name()));
        end
        continue;
      end

      if (state.kind != aqf_ref_model::UnitData && state.kind != aqf_ref_model::UnitUnreadable &&
          state.kind != aqf_ref_model::UnitUndefined) begin
        fail($sformatf("LPN 0x%0h maps to entry 0x%08h, expected %s", lpn, entry,
                       state.kind.name()));
        continue;
      end
      if (entry >> aqf_pkg::PuaWidth != 0) begin
        fail($sformatf("LPN 0x%0h entry 0x%08h has bits set above the PUA", lpn, entry));
        continue;
      end

      pua = aqf_pkg::entry_to_pua(entry);
      mapped++;
      if (pua.superblock >= aqf_pkg::Superblocks || pua.page >= aqf_pkg::SummaryPage) begin
        fail($sformatf("LPN 0x%0h maps outside the data pages: %s", lpn, pua_text(pua)));
        continue;
      end
      if (owner.exists(longint'(pua))) begin
        fail($sformatf("LPNs 0x%0h and 0x%0h both map to %s", owner[longint'(pua)], lpn,
                       pua_text(pua)));
        continue;
      end
      owner[longint'(pua)] = lpn;
      if (map_count.exists(int'(pua.superblock))) map_count[int'(pua.superblock)]++;
      else map_count[int'(pua.superblock)] = 1;

      if (!backdoor.nand_unit(pua, token, spare_lpn, spare_seq)) begin
        fail($sformatf("LPN 0x%0h maps to %s, which is not programmed", lpn, pua_text(pua)));
        continue;
      end
      if (state.kind == aqf_ref_model::UnitUndefined) begin
        if (spare_lpn != lpn[31:0])
          fail($sformatf("LPN 0x%0h (undefined) at %s: spare LPN 0x%0h", lpn, pua_text(pua),
                         spare_lpn));
        continue;
      end
      if (spare_lpn != lpn[31:0] || spare_seq != state.seq[47:0])
        fail($sformatf("LPN 0x%0h at %s: spare LPN 0x%0h seq %0d, expected seq %0d", lpn,
                       pua_text(pua), spare_lpn, spare_seq, state.seq));
      if (token != state.token)
        fail($sformatf("LPN 0x%0h at %s: token 0x%0h, expected 0x%0h", lpn, pua_text(pua),
                       token, state.token));
    end
  endfunction

  // /C: every written translation page named by the directory lies on
  // four units of one data page, unit k holding segment k with spare LPN
  // {1, page} and sequence number 0, and no unit is named twice. Its four
  // units are added to map_count, so call this after check_map.
  function void check_directory(aqf_ref_backdoor backdoor, int unsigned directory[]);
    longint unsigned owner[longint unsigned];
    foreach (directory[page]) begin
      aqf_pkg::map_entry_t entry = directory[page];
      aqf_pkg::pua_t pua;
      if (entry == aqf_pkg::MapUnmapped) continue;
      if (!aqf_pkg::entry_is_pua(entry) || entry >> aqf_pkg::PuaWidth != 0) begin
        fail($sformatf("translation page %0d has directory entry 0x%08h", page, entry));
        continue;
      end
      pua = aqf_pkg::entry_to_pua(entry);
      if (pua.unit != 0 || pua.superblock >= aqf_pkg::Superblocks ||
          pua.page >= aqf_pkg::SummaryPage) begin
        fail($sformatf("translation page %0d at %s, not unit 0 of a data page", page,
                       pua_text(pua)));
        continue;
      end
      if (owner.exists(longint'(pua))) begin
        fail($sformatf("translation pages %0d and %0d both at %s", owner[longint'(pua)], page,
                       pua_text(pua)));
        continue;
      end
      owner[longint'(pua)] = page;
      for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
        longint unsigned token;
        logic [31:0] spare_lpn;
        logic [47:0] spare_seq;
        pua.unit = aqf_pkg::unit_t'(unit);
        if (!backdoor.nand_unit(pua, token, spare_lpn, spare_seq)) begin
          fail($sformatf("translation page %0d: %s is not programmed", page, pua_text(pua)));
          continue;
        end
        if (spare_lpn != (32'h8000_0000 | 32'(page)) || spare_seq != 0)
          fail($sformatf("translation page %0d: %s has spare LPN 0x%08h seq %0d", page,
                         pua_text(pua), spare_lpn, spare_seq));
        if (map_count.exists(int'(pua.superblock))) map_count[int'(pua.superblock)]++;
        else map_count[int'(pua.superblock)] = 1;
      end
    end
  endfunction

  // Valid counts read from table 0, one per superblock
  function void check_valid_counts(int unsigned valid[]);
    if (valid.size() != aqf_pkg::Superblocks) begin
      fail($sformatf("%0d valid counts given for %0d superblocks", valid.size(),
                     aqf_pkg::Superblocks));
      return;
    end
    foreach (valid[sb]) begin
      int unsigned count = map_count.exists(sb) ? map_count[sb] : 0;
      if (valid[sb] != count)
        fail($sformatf("superblock %0d valid count %0d, map entries pointing into it %0d", sb,
                       valid[sb], count));
    end
  endfunction

endclass
