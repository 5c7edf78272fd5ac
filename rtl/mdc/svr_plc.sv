// ============================================================================
// svr_plc.sv : placement decision in the modify slot
// ============================================================================

module svr_plc
  import svr_pkg::*;
(
    input  svr_cop_t  op_i,
    input  svr_desc_t desc_i,
    input  logic      fill_err_i,
    output svr_mop_t  mop_o
);

  logic [ClassW-1:0] cur_cls;
  logic              is_write;
  logic              is_read;

  assign cur_cls  = desc_i.cls[op_i.lop.line];
  assign is_write = op_i.lop.op == LopWrite;
  assign is_read  = op_i.lop.op == LopRead || op_i.lop.op == LopMerge;

  always_comb begin
    mop_o       = '0;
    mop_o.lop   = op_i.lop;
    mop_o.place = PlaceNone;
    mop_o.resp  = RespOkay;
    mop_o.err   = ErrNone;
    mop_o.desc  = desc_i;

    if (op_i.lop.mode == ModeBypass) begin
      mop_o.place = PlaceBypass;
      mop_o.cls   = ClassW'(ClassRaw);
      mop_o.desc  = '0;
    end else if (op_i.lop.mode != ModeCip || !(is_write || is_read)) begin
      // tiered placement and page-move ops arrive with the allocator
      mop_o.resp = RespSlverr;
      mop_o.err  = ErrCmd;
      mop_o.desc = '0;
    end else if (fill_err_i) begin
      mop_o.resp = RespSlverr;
      mop_o.err  = ErrDescFill;
      mop_o.desc = '0;
    end else if (desc_i.poison) begin
      mop_o.resp = RespSlverr;
      mop_o.err  = ErrPoison;
    end else if (is_write) begin
      mop_o.cls                     = op_i.cmp.cls;
      mop_o.place                   = op_i.cmp.cls == '0 ? PlaceNone : PlaceHome;
      mop_o.desc.cls[op_i.lop.line] = op_i.cmp.cls;
    end else begin
      mop_o.cls   = cur_cls;
      mop_o.place = cur_cls == '0 ? PlaceNone : PlaceHome;
    end
  end

endmodule
