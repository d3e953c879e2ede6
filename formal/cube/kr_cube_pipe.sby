[tasks]
cells
regions
cells_cover

[options]
cells: mode prove
cells: depth 6
regions: mode prove
regions: depth 6
cells_cover: mode cover
cells_cover: depth 48
timeout 1500

[engines]
cells: smtbmc yices
regions: smtbmc yices
cells_cover: smtbmc bitwuzla

[script]
cells: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
regions: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_REGIONS -G PROOF_TX_MAX=12 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_cover: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=3 -G PROOF_LOG2_ND=1 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
prep -top kr_cube_pipe_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/cube/kr_cube_pkg.sv rtl/cube/kr_cube_pkg.sv
rtl/cube/kr_cube_pipe.sv rtl/cube/kr_cube_pipe.sv
formal/cube/kr_cube_pipe_props.sv formal/cube/kr_cube_pipe_props.sv
formal/cube/kr_cube_pipe_formal.sv formal/cube/kr_cube_pipe_formal.sv
formal/cube/kr_cube_pipe_bind.sv formal/cube/kr_cube_pipe_bind.sv
formal/cube/kr_cube_pipe.f formal/cube/kr_cube_pipe.f
