# Proof of tdm_tx's transmitter rules at the top level with any BCLK, FSYNC,
# enable, format, slot mask, samples, loads and reset, at one, two and three
# channels of 16 bits.
[tasks]
n1
n2
n3
cover_n1 n1 cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40
timeout 1200

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
--pycode-begin--
n_ch = 1 if "n1" in tags else 2 if "n2" in tags else 3
output(f"read_slang -G N_CH={n_ch} -G SAMPLE_W=16 --top formal_tdm_tx sync_2ff.sv"
       " tdm_port_pkg.sv tdm_bclk_if.sv tdm_frame_if.sv tdm_bclk_frontend.sv tdm_framer.sv"
       " tdm_tx_serializer.sv tdm_tx.sv formal_tdm_framer_props.sv formal_tdm_tx.sv")
--pycode-end--
prep -top formal_tdm_tx

[files]
../../../rtl/common/sync_2ff.sv
../../../rtl/tdm_port/tdm_port_pkg.sv
../../../rtl/tdm_port/tdm_bclk_if.sv
../../../rtl/tdm_port/tdm_frame_if.sv
../../../rtl/tdm_port/tdm_bclk_frontend.sv
../../../rtl/tdm_port/tdm_framer.sv
../../../rtl/tdm_port/tdm_tx_serializer.sv
../../../rtl/tdm_port/tdm_tx.sv
formal_tdm_framer_props.sv
formal_tdm_tx.sv
