[tasks]
beats
beats_full
cells
regions
cells_full
regions_full
cells_cover
beats_full_t5
beats_full_t6
beats_full_t7
beats_full_t8
beats_full_t9
beats_full_t10
beats_full_t11
beats_full_t12
cells_full_t5
cells_full_t6
cells_full_t7
cells_full_t8
cells_full_t9
cells_full_t10
cells_full_t11
cells_full_t12
regions_full_t1_12

[options]
beats: mode prove
beats: depth 3
beats_full: mode prove
beats_full: depth 3
cells: mode prove
cells: depth 3
regions: mode prove
regions: depth 3
cells_full: mode prove
cells_full: depth 3
regions_full: mode prove
regions_full: depth 3
cells_cover: mode cover
cells_cover: depth 48
beats_full_t5: mode prove
beats_full_t5: depth 3
beats_full_t6: mode prove
beats_full_t6: depth 3
beats_full_t7: mode prove
beats_full_t7: depth 3
beats_full_t8: mode prove
beats_full_t8: depth 3
beats_full_t9: mode prove
beats_full_t9: depth 3
beats_full_t10: mode prove
beats_full_t10: depth 3
beats_full_t11: mode prove
beats_full_t11: depth 3
beats_full_t12: mode prove
beats_full_t12: depth 3
cells_full_t5: mode prove
cells_full_t5: depth 3
cells_full_t6: mode prove
cells_full_t6: depth 3
cells_full_t7: mode prove
cells_full_t7: depth 3
cells_full_t8: mode prove
cells_full_t8: depth 3
cells_full_t9: mode prove
cells_full_t9: depth 3
cells_full_t10: mode prove
cells_full_t10: depth 3
cells_full_t11: mode prove
cells_full_t11: depth 3
cells_full_t12: mode prove
cells_full_t12: depth 3
regions_full_t1_12: mode prove
regions_full_t1_12: depth 3
timeout 1500

[engines]
beats: smtbmc bitwuzla
beats_full: smtbmc bitwuzla
cells: smtbmc bitwuzla
regions: smtbmc bitwuzla
cells_full: smtbmc bitwuzla
regions_full: smtbmc bitwuzla
cells_cover: smtbmc bitwuzla
beats_full_t5: smtbmc bitwuzla
beats_full_t6: smtbmc bitwuzla
beats_full_t7: smtbmc bitwuzla
beats_full_t8: smtbmc bitwuzla
beats_full_t9: smtbmc bitwuzla
beats_full_t10: smtbmc bitwuzla
beats_full_t11: smtbmc bitwuzla
beats_full_t12: smtbmc bitwuzla
cells_full_t5: smtbmc bitwuzla
cells_full_t6: smtbmc bitwuzla
cells_full_t7: smtbmc bitwuzla
cells_full_t8: smtbmc bitwuzla
cells_full_t9: smtbmc bitwuzla
cells_full_t10: smtbmc bitwuzla
cells_full_t11: smtbmc bitwuzla
cells_full_t12: smtbmc bitwuzla
regions_full_t1_12: smtbmc bitwuzla

[script]
beats: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MAX=4 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
regions: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_REGIONS -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MAX=4 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
regions_full: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_REGIONS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MAX=4 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_cover: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=3 -G PROOF_LOG2_ND=1 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t5: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=5 -G PROOF_TX_MAX=5 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t6: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=6 -G PROOF_TX_MAX=6 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t7: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=7 -G PROOF_TX_MAX=7 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t8: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=8 -G PROOF_TX_MAX=8 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t9: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=9 -G PROOF_TX_MAX=9 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t10: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=10 -G PROOF_TX_MAX=10 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t11: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=11 -G PROOF_TX_MAX=11 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
beats_full_t12: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_BEATS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=12 -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t5: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=5 -G PROOF_TX_MAX=5 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t6: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=6 -G PROOF_TX_MAX=6 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t7: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=7 -G PROOF_TX_MAX=7 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t8: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=8 -G PROOF_TX_MAX=8 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t9: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=9 -G PROOF_TX_MAX=9 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t10: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=10 -G PROOF_TX_MAX=10 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t11: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=11 -G PROOF_TX_MAX=11 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_full_t12: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MIN=12 -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
regions_full_t1_12: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_REGIONS -G PROOF_LOG2_NR=11 -G PROOF_LOG2_ND=9 -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
prep -top kr_cube_pipe_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/cube/kr_cube_pkg.sv rtl/cube/kr_cube_pkg.sv
rtl/cube/kr_cube_pack.sv rtl/cube/kr_cube_pack.sv
rtl/cube/kr_cube_pipe.sv rtl/cube/kr_cube_pipe.sv
formal/cube/kr_cube_pipe_props.sv formal/cube/kr_cube_pipe_props.sv
formal/cube/kr_cube_pipe_formal.sv formal/cube/kr_cube_pipe_formal.sv
formal/cube/kr_cube_pipe_bind.sv formal/cube/kr_cube_pipe_bind.sv
formal/cube/kr_cube_pipe.f formal/cube/kr_cube_pipe.f
