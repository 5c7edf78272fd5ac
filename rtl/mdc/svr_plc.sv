// ============================================================================
// svr_plc.sv : placement decision in the modify slot
// ============================================================================

module svr_plc
  import svr_pkg::*;
  import svr_mdc_pkg::*;
(
    input svr_cop_t  op_i,
    input svr_desc_t desc_i,
    input mdc_lay_t  lay_i,
    input logic      fill_err_i,
    input logic      sample_i,

    // lock state of the page
    input logic locked_i,
    input logic hold_i,

    // frame offer and ring room for the writer's partition, capacity state
    // of the owner and of the page
    input logic                 frame_valid_i,
    input logic [ChunkPtrW-1:0] frame_i,
    input logic                 append_ok_i,
    input logic                 frame_claim_i,
    input logic                 parked_i,
    input logic                 lapfail_i,
    input logic                 capfail_i,
    input logic                 frame_wait_i,
    input logic                 own_lapfail_i,
    input logic [     HotW-1:0] promote_i,

    output svr_mop_t  mop_o,
    output mdc_lay_t  lay_o,
    output logic      change_o,
    output logic      nack_o,
    output svr_nack_e nack_cause_o,
    output logic      take_o,
    output logic      append_o,
    output logic      promote_o,
    output logic      repack_o,
    output logic      force_o,
    output logic      park_o,
    output logic      force_own_o,
    output logic      dirty_o
);

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic [   ClassW-1:0] cur_cls;
  logic [   ClassW-1:0] new_cls;
  logic                 is_write;
  logic                 is_read;
  logic                 is_host;
  logic [ NumSlots-1:0] own_slot;
  logic [ NumSlots-1:0] usable;
  logic [ NumSlots-1:0] free_slot;
  logic [          1:0] own_idx;
  logic [          1:0] free_idx;
  logic [     HotW-1:0] hot_inc;
  logic [SumW+1:0]      layout_end;

  assign cur_cls  = desc_i.cls[op_i.lop.line];
  assign new_cls  = op_i.cmp.cls;
  assign is_write = op_i.lop.op == LopWrite;
  assign is_read  = op_i.lop.op == LopRead || op_i.lop.op == LopMerge ||
                    op_i.lop.op == LopCopyRd;
  assign is_host  = op_i.lop.op != LopCopyRd;

  // Slot k lies at 512 n - 64 (k+1) bytes and is usable at or above the
  // packed end 8 sum, compared here in 8-byte units.
  assign layout_end = (SumW + 2)'(lay_i.chunks) << 6;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      own_slot[k]  = desc_i.slot[k].valid && desc_i.slot[k].line == op_i.lop.line;
      usable[k]    = layout_end >= (SumW + 2)'(lay_i.sum) + (SumW + 2)'(8 * (k + 1));
      free_slot[k] = !desc_i.slot[k].valid && usable[k];
    end
  end

  always_comb begin
    own_idx  = '0;
    free_idx = '0;
    for (int k = int'(NumSlots) - 1; k >= 0; k--) begin
      if (own_slot[k]) begin
        own_idx = 2'(unsigned'(k));
      end
      if (free_slot[k]) begin
        free_idx = 2'(unsigned'(k));
      end
    end
  end

  assign hot_inc = desc_i.hotness == '1 ? desc_i.hotness : desc_i.hotness + 1'b1;

  // ==========================================================================
  // Decision
  // ==========================================================================
  always_comb begin
    svr_desc_t d;
    logic      counted;

    mop_o        = '0;
    mop_o.lop    = op_i.lop;
    mop_o.place  = PlaceNone;
    mop_o.resp   = RespOkay;
    mop_o.err    = ErrNone;
    mop_o.desc   = desc_i;
    lay_o        = lay_i;
    change_o     = 1'b0;
    nack_o       = 1'b0;
    nack_cause_o = NackMshr;
    take_o       = 1'b0;
    append_o     = 1'b0;
    promote_o    = 1'b0;
    repack_o     = 1'b0;
    force_o      = 1'b0;
    park_o       = 1'b0;
    force_own_o  = 1'b0;
    dirty_o      = 1'b0;
    counted      = 1'b0;
    d            = desc_i;

    if (op_i.lop.mode == ModeBypass) begin
      mop_o.place = PlaceBypass;
      mop_o.cls   = ClassW'(ClassRaw);
      mop_o.desc  = '0;
    end else if (!(is_write || is_read) || (op_i.lop.mode == ModeCip && !is_host)) begin
      mop_o.resp = RespSlverr;
      mop_o.err  = ErrCmd;
      mop_o.desc = '0;
    end else if (fill_err_i) begin
      mop_o.resp = RespSlverr;
      mop_o.err  = ErrDescFill;
      mop_o.desc = '0;
    end else if (desc_i.poison && is_host) begin
      // A copy read of a poisoned page is placed as usual. Its commit fails
      // on the poison bit, and a refused read would be logged as ErrCopy.
      mop_o.resp = RespSlverr;
      mop_o.err  = ErrPoison;
    end else if (op_i.lop.mode == ModeCip) begin
      // compress in place
      if (is_write) begin
        mop_o.cls             = new_cls;
        mop_o.place           = new_cls == '0 ? PlaceNone : PlaceHome;
        d.cls[op_i.lop.line]  = new_cls;
        lay_o.sum             = lay_i.sum - SumW'(cur_cls) + SumW'(new_cls);
        change_o              = 1'b1;
      end else begin
        mop_o.cls   = cur_cls;
        mop_o.place = cur_cls == '0 ? PlaceNone : PlaceHome;
      end
    end else if (desc_i.tier) begin
      // uncompressed tier
      counted = is_host;
      if (is_read) begin
        mop_o.cls   = cur_cls == '0 ? '0 : ClassW'(ClassRaw);
        mop_o.place = cur_cls == '0 ? PlaceNone : PlaceFrame;
      end else if (locked_i && hold_i) begin
        nack_o       = 1'b1;
        nack_cause_o = NackMove;
        counted      = 1'b0;
      end else begin
        mop_o.cls            = new_cls == '0 ? '0 : ClassW'(ClassRaw);
        mop_o.place          = new_cls == '0 ? PlaceNone : PlaceFrame;
        d.cls[op_i.lop.line] = new_cls;
        lay_o.sum            = lay_i.sum - SumW'(cur_cls) + SumW'(new_cls);
        change_o             = 1'b1;
        dirty_o              = locked_i;
      end
    end else if (lay_i.chunks == '0) begin
      // compressed, no storage: hotness is not counted, so the page stays
      // all zero until its first non-zero write
      if (is_read || new_cls == '0) begin
        mop_o.place = PlaceNone;
        dirty_o     = is_write && locked_i;
      end else if (locked_i) begin
        nack_o       = 1'b1;
        nack_cause_o = NackMove;
      end else if (frame_valid_i && append_ok_i && !frame_claim_i) begin
        d                    = '0;
        d.tier               = 1'b1;
        d.part               = op_i.lop.part;
        d.ring               = 1'b1;
        d.hotness            = sample_i ? hot_inc : desc_i.hotness;
        d.chunk[0]           = frame_i;
        d.cls[op_i.lop.line] = new_cls;
        lay_o.sum            = SumW'(new_cls);
        lay_o.chunks         = ChunkCntW'(1);
        mop_o.cls            = ClassW'(ClassRaw);
        mop_o.place          = PlaceFrame;
        change_o             = 1'b1;
        take_o               = 1'b1;
        append_o             = 1'b1;
      end else if (lapfail_i && parked_i) begin
        mop_o.resp = RespSlverr;
        mop_o.err  = ErrSpace;
      end else begin
        // A write that was not parked yet parks now, and a failed lap does
        // not refuse it. A write behind an older parked one parks as well.
        nack_o       = 1'b1;
        nack_cause_o = frame_valid_i && !frame_claim_i ? NackRing : NackFrame;
        force_o      = !frame_valid_i;
        park_o       = !parked_i && nack_cause_o == NackFrame;
      end
    end else begin
      // compressed with storage
      counted = is_host;
      if (is_read) begin
        if (|own_slot) begin
          mop_o.cls   = ClassW'(ClassRaw);
          mop_o.place = PlaceSlot;
          mop_o.slot  = own_idx;
        end else begin
          mop_o.cls   = cur_cls;
          mop_o.place = cur_cls == '0 ? PlaceNone : PlacePacked;
        end
      end else if (locked_i && hold_i) begin
        nack_o       = 1'b1;
        nack_cause_o = NackMove;
        counted      = 1'b0;
      end else if (new_cls <= cur_cls) begin
        // svr_ldec takes the layout class from the descriptor and stores the
        // line in the form of that class, which depends on the new class
        mop_o.cls   = new_cls;
        mop_o.place = cur_cls == '0 ? PlaceNone : PlacePacked;
        for (int unsigned k = 0; k < NumSlots; k++) begin
          if (own_slot[k]) begin
            d.slot[k].valid = 1'b0;
          end
        end
        change_o = 1'b1;
        dirty_o  = locked_i;
      end else if (|own_slot) begin
        mop_o.cls   = ClassW'(ClassRaw);
        mop_o.place = PlaceSlot;
        mop_o.slot  = own_idx;
        dirty_o     = locked_i;
      end else if (|free_slot) begin
        mop_o.cls                = ClassW'(ClassRaw);
        mop_o.place              = PlaceSlot;
        mop_o.slot               = free_idx;
        d.slot[free_idx].valid   = 1'b1;
        d.slot[free_idx].line    = op_i.lop.line;
        change_o                 = 1'b1;
        dirty_o                  = locked_i;
      end else if (locked_i) begin
        nack_o       = 1'b1;
        nack_cause_o = NackMove;
        counted      = 1'b0;
      end else if (capfail_i || (frame_wait_i && own_lapfail_i)) begin
        mop_o.resp = RespSlverr;
        mop_o.err  = ErrSpace;
        counted    = 1'b0;
      end else begin
        // The owner's last repack became a promotion that found no frame,
        // so the write waits for a frame as a first write does and keeps
        // the owner's sweep forced while it waits.
        nack_o       = 1'b1;
        nack_cause_o = NackRepack;
        repack_o     = 1'b1;
        force_own_o  = frame_wait_i;
        counted      = 1'b0;
      end
      promote_o = counted && sample_i && promote_i != '0 && hot_inc >= promote_i && !locked_i;
    end

    // hotness, sampled in the hit stage
    if (counted && sample_i && d.hotness != '1) begin
      d.hotness = hot_inc;
      change_o  = 1'b1;
    end
    if (mop_o.resp == RespOkay && !nack_o) begin
      mop_o.desc = d;
    end else begin
      lay_o = lay_i;
    end
  end

endmodule
