[tasks]
cells
cells_bmc
cells_cover
regions
regions_bmc

[options]
cells: mode prove
regions: mode prove
cells_bmc: mode bmc
cells_bmc: depth 48
cells_cover: mode cover
cells_cover: depth 48
regions_bmc: mode bmc
regions_bmc: depth 32
timeout 1500

[engines]
cells: abc pdr
regions: abc pdr
cells_bmc: abc bmc3
cells_cover: smtbmc bitwuzla
regions_bmc: abc bmc3

[script]
cells: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_bmc: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=3 -G PROOF_LOG2_ND=1 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
cells_cover: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_CELLS -G PROOF_LOG2_NR=3 -G PROOF_LOG2_ND=1 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
regions: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_REGIONS --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
regions_bmc: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_REGIONS -G PROOF_LOG2_NR=3 -G PROOF_LOG2_ND=1 --top kr_cube_pipe_formal -f formal/cube/kr_cube_pipe.f
prep -top kr_cube_pipe_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/cube/kr_cube_pkg.sv rtl/cube/kr_cube_pkg.sv
rtl/cube/kr_cube_pipe.sv rtl/cube/kr_cube_pipe.sv
formal/cube/kr_cube_pipe_props.sv formal/cube/kr_cube_pipe_props.sv
formal/cube/kr_cube_pipe_formal.sv formal/cube/kr_cube_pipe_formal.sv
formal/cube/kr_cube_pipe_bind.sv formal/cube/kr_cube_pipe_bind.sv
formal/cube/kr_cube_pipe.f formal/cube/kr_cube_pipe.f
