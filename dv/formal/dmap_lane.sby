[tasks]
prove_sign_xi prove
prove_sign_xq prove
prove_sign_yi prove
prove_sign_yq prove
prove_level_xi prove
prove_level_xq prove
prove_level_yi prove
prove_level_yq prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove_sign_xi: read_slang -I rtl/include -G COMP=0 -G LEVEL=0 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_sign_xq: read_slang -I rtl/include -G COMP=1 -G LEVEL=0 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_sign_yi: read_slang -I rtl/include -G COMP=2 -G LEVEL=0 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_sign_yq: read_slang -I rtl/include -G COMP=3 -G LEVEL=0 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_level_xi: read_slang -I rtl/include -G COMP=0 -G LEVEL=1 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_level_xq: read_slang -I rtl/include -G COMP=1 -G LEVEL=1 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_level_yi: read_slang -I rtl/include -G COMP=2 -G LEVEL=1 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prove_level_yq: read_slang -I rtl/include -G COMP=3 -G LEVEL=1 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
cover: read_slang -I rtl/include -G COMP=0 -G LEVEL=0 --top sbr_dmap_lane_prop rtl/dmap/sbr_dmap_lane.v dv/formal/sbr_dmap_lane_prop.sv
prep -top sbr_dmap_lane_prop

[files]
rtl/dmap/sbr_dmap_lane.v rtl/dmap/sbr_dmap_lane.v
rtl/include/sbr_defs.vh rtl/include/sbr_defs.vh
dv/formal/sbr_dmap_lane_prop.sv dv/formal/sbr_dmap_lane_prop.sv
