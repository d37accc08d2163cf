// GC engine internal types

package aqf_gc_pkg;

  import aqf_pkg::*;

  // Unit location within the victim, {page, die, plane, unit}
  localparam int unsigned OffsetWidth = PuaWidth - SuperblockWidth;
  typedef logic [OffsetWidth-1:0] offset_t;

  // Entry index within a block's summary, {page, unit}
  localparam int unsigned EntryIndexWidth = PageWidth + UnitWidth;
  typedef logic [EntryIndexWidth-1:0] entry_index_t;

  // Block within the superblock, {die, plane}
  localparam int unsigned BlockIndexWidth = DieWidth + PlaneWidth;
  typedef logic [BlockIndexWidth-1:0] block_index_t;

  // One walked entry. A spare entry has no LPN yet, it comes from the
  // unit's spare area after the read. A map entry is a translation-page unit
  // of a map block (/C), and its LPN is the page number.
  typedef struct packed {
    logic        map;
    logic        scrub;
    superblock_t superblock;
    logic        spare;
    offset_t     offset;
    lpn_t        lpn;
  } entry_t;

  // Context kinds, above the slot or ring index
  localparam int unsigned CtxKindWidth = 2;
  localparam int unsigned MapCtxKindWidth = CtxKindWidth;

  typedef enum logic [CtxKindWidth-1:0] {
    MapKindCheck       = 2'd0,
    MapKindLost        = 2'd1,
    MapKindSweepLookup = 2'd2,
    MapKindSweepSwap   = 2'd3
  } map_ctx_kind_e;

  typedef enum logic [CtxKindWidth-1:0] {
    DieKindSummary    = 2'd0,
    DieKindRelocation = 2'd1,
    DieKindSpare      = 2'd2
  } die_ctx_kind_e;

  // Summary units held by the victim walker, one per die so that the walk
  // spreads the slots over every die, and at least four to read ahead. A
  // scrub covers one die and keeps four.
  localparam int unsigned SummaryRing = (Dies > 4) ? Dies : 4;
  localparam int unsigned ScrubRing = 4;

  // Relocation slots that only a scrub may take. A scrub gates the retire of
  // a failed block, which the GC stream can wait for, so it must never wait
  // for a slot that holds a victim unit.
  localparam int unsigned ScrubSlots = 4;

  // Owned-handle shares. GC data covers the slots, the GC program filling
  // and two queued GC programs per die, because a relocated unit keeps its
  // handle until its GC program passes.
  localparam int unsigned WalkerShare = SummaryRing;
  localparam int unsigned DataShare = RelocationSlots + (2 * Dies + 1) * UnitsPerProgram;
  localparam int unsigned ShareCountWidth = $clog2(DataShare + WalkerShare + 1);

  // Map sweep results in flight, the result space of one map port
  localparam int unsigned SweepDepth = 16;

  // Buffer read tags of the victim and scrub walkers
  localparam logic WalkTagVictim = 1'b0;
  localparam logic WalkTagScrub = 1'b1;

  // Map victims of /C. The spare LPN of a map unit is its translation page
  // with bit 31 set, and the page's four units are units 0 to 3 of one NAND
  // page. The map walker is told apart by one context bit on die reads and
  // one on buffer reads.
  localparam int unsigned MapPageWidth = LpnWidth - $clog2(EntriesPerTranslationPage);
  localparam int unsigned MapPages = 1 << MapPageWidth;
  localparam int unsigned MapRing = 4;
  localparam int unsigned MapWalkerShare = VariantC ? MapRing : 0;
  localparam int unsigned DieCtxMapBit = RelocationSlotWidth + CtxKindWidth;
  localparam int unsigned BufCtxMapBit = 1;

  typedef logic [MapPageWidth-1:0] map_page_t;

endpackage
