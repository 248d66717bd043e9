# Proof of tdm_rx's receiver rules at the top level with any BCLK, FSYNC,
# SDIN, enable, format and reset, at one, two and three channels of 16 bits.
[tasks]
n1
n2
n3
cover_n1 n1 cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 48
timeout 1200

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
--pycode-begin--
n_ch = 1 if "n1" in tags else 2 if "n2" in tags else 3
output(f"read_slang -G N_CH={n_ch} -G SAMPLE_W=16 --top formal_tdm_rx sync_2ff.sv"
       " tdm_port_pkg.sv tdm_bclk_if.sv tdm_frame_if.sv tdm_bclk_frontend.sv tdm_framer.sv"
       " tdm_rx_deframer.sv tdm_rx.sv formal_tdm_framer_props.sv formal_tdm_rx.sv")
--pycode-end--
prep -top formal_tdm_rx

[files]
../../../rtl/common/sync_2ff.sv
../../../rtl/tdm_port/tdm_port_pkg.sv
../../../rtl/tdm_port/tdm_bclk_if.sv
../../../rtl/tdm_port/tdm_frame_if.sv
../../../rtl/tdm_port/tdm_bclk_frontend.sv
../../../rtl/tdm_port/tdm_framer.sv
../../../rtl/tdm_port/tdm_rx_deframer.sv
../../../rtl/tdm_port/tdm_rx.sv
formal_tdm_framer_props.sv
formal_tdm_rx.sv
