// ============================================================================
// svr_ldec_form.sv : write beats from the store buffer entry
// ============================================================================

module svr_ldec_form
  import svr_pkg::*;
(
    input  svr_place_e              place_i,
    input  logic       [ClassW-1:0] layout_cls_i,
    input  logic       [ClassW-1:0] new_cls_i,
    input  logic       [       2:0] word_i,
    input  logic                    narrow_i,
    input  svr_store_t              store_i,
    output svr_wdata_t              beat0_o,
    output svr_wdata_t              beat1_o
);

  localparam int unsigned WinBytes = 2 * LineBytes;
  localparam int unsigned WinBits = 2 * HostDataW;
  localparam logic [ClassW-1:0] ClassZero = 0;
  localparam logic [ClassW-1:0] ClassRepeat = 1;

  // ==========================================================================
  // Stored form at the layout class
  // ==========================================================================
  logic [HostDataW-1:0] stored;
  logic [HostStrbW-1:0] stored_strb;

  always_comb begin
    stored = store_i.payload;
    if (layout_cls_i == ClassW'(ClassRaw)) begin
      stored = store_i.raw;
    end else if (layout_cls_i > ClassRepeat) begin
      if (new_cls_i == ClassZero) begin
        stored = HostDataW'(HdrZero);
      end else if (new_cls_i == ClassRepeat) begin
        stored = HostDataW'({store_i.payload[63:0], HdrRepeat});
      end
    end
  end

  assign stored_strb = ~({HostStrbW{1'b1}} << {layout_cls_i[ClassW-1:0], 3'b000});

  // ==========================================================================
  // Packed window
  // ==========================================================================
  logic [ WinBits-1:0] window;
  logic [WinBytes-1:0] window_strb;

  assign window      = WinBits'(stored) << {word_i, 6'b0};
  assign window_strb = WinBytes'(stored_strb) << {word_i, 3'b0};

  // ==========================================================================
  // Beat select
  // ==========================================================================
  always_comb begin
    beat0_o = '0;
    beat1_o = '0;
    if (place_i == PlaceHome) begin
      beat0_o.data = store_i.payload;
      beat0_o.strb = narrow_i ? HostStrbW'({(HostStrbW / 2) {1'b1}}) : '1;
    end else if (place_i == PlacePacked) begin
      beat0_o.data = window[HostDataW-1:0];
      beat0_o.strb = window_strb[HostStrbW-1:0];
      beat1_o.data = window[WinBits-1:HostDataW];
      beat1_o.strb = window_strb[WinBytes-1:HostStrbW];
    end else begin
      beat0_o.data = store_i.raw;
      beat0_o.strb = store_i.strb;
    end
  end

endmodule
