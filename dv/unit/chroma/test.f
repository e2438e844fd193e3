rtl/pkg/alr_pkg.sv
rtl/common/alr_clk_gate.sv
rtl/chroma/alr_chroma_pkg.sv
rtl/chroma/alr_chroma_fill.sv
rtl/chroma/alr_chroma_pred.sv
rtl/chroma/alr_chroma_sad.sv
rtl/chroma/alr_chroma_transform.sv
rtl/chroma/alr_chroma_quant.sv
rtl/chroma/alr_chroma_dc.sv
rtl/chroma/alr_chroma_dequant.sv
rtl/chroma/alr_chroma_inverse.sv
rtl/chroma/alr_chroma_out.sv
rtl/chroma/alr_chroma.sv
dv/unit/chroma/tb_chroma.sv
