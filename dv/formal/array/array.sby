[tasks]
map maps
map_column maps
map_depth maps
once pairs
once_column pairs
once_depth pairs
beat
count_64_64 count
count_64_128 count
count_64_256 count
count_128_64 count
count_128_128 count
count_128_256 count
count_256_64 count
count_256_128 count
count_256_256 count
count_40_56 count
count_120_72 count
count_248_88 count
count_136_248 count
count_32_40_32 count
count_40_32_32 count
count_40_40_32 count
count_32_64_32 count

[options]
maps: mode prove
maps: depth 1
pairs: mode prove
pairs: depth 1
beat: mode prove
beat: depth 1
count: mode bmc
count_64_64: depth 66
count_64_128: depth 130
count_64_256: depth 258
count_128_64: depth 130
count_128_128: depth 258
count_128_256: depth 514
count_256_64: depth 258
count_256_128: depth 514
count_256_256: depth 1026
count_40_56: depth 43
count_120_72: depth 149
count_248_88: depth 364
count_136_248: depth 553
count_32_40_32: depth 1026
count_40_32_32: depth 1026
count_40_40_32: depth 1362
count_32_64_32: depth 1538

[engines]
maps: smtbmc bitwuzla
pairs: smtbmc bitwuzla
beat: smtbmc bitwuzla
count: abc bmc3

[script]
map: read_slang --top vx_array_map_formal -G KIND=0 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_gather.sv vx_array_scatter.sv vx_array_map_formal.sv
map_column: read_slang --top vx_array_map_formal -G KIND=1 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_gather.sv vx_array_scatter.sv vx_array_map_formal.sv
map_depth: read_slang --top vx_array_map_formal -G KIND=2 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_gather.sv vx_array_scatter.sv vx_array_map_formal.sv
once: read_slang --top vx_array_once_formal -G KIND=0 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_once_formal.sv
once_column: read_slang --top vx_array_once_formal -G KIND=1 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_once_formal.sv
once_depth: read_slang --top vx_array_once_formal -G KIND=2 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_once_formal.sv
beat: read_slang --top vx_array_beat_formal vx_pkg.sv vx_array_row_base.sv vx_array_beat_map.sv vx_array_beat_formal.sv
count_64_64: read_slang --top vx_array_count_formal -G N_R=64 -G N_C=64 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_64_128: read_slang --top vx_array_count_formal -G N_R=64 -G N_C=128 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_64_256: read_slang --top vx_array_count_formal -G N_R=64 -G N_C=256 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_128_64: read_slang --top vx_array_count_formal -G N_R=128 -G N_C=64 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_128_128: read_slang --top vx_array_count_formal -G N_R=128 -G N_C=128 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_128_256: read_slang --top vx_array_count_formal -G N_R=128 -G N_C=256 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_256_64: read_slang --top vx_array_count_formal -G N_R=256 -G N_C=64 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_256_128: read_slang --top vx_array_count_formal -G N_R=256 -G N_C=128 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_256_256: read_slang --top vx_array_count_formal -G N_R=256 -G N_C=256 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_40_56: read_slang --top vx_array_count_formal -G N_R=64 -G ROW_SHORT=3 -G N_C=64 -G COL_SHORT=1 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_120_72: read_slang --top vx_array_count_formal -G N_R=128 -G ROW_SHORT=1 -G N_C=128 -G COL_SHORT=7 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_248_88: read_slang --top vx_array_count_formal -G N_R=256 -G ROW_SHORT=1 -G N_C=128 -G COL_SHORT=5 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_136_248: read_slang --top vx_array_count_formal -G N_R=256 -G ROW_SHORT=15 -G N_C=256 -G COL_SHORT=1 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_32_40_32: read_slang --top vx_array_count_formal -G N_R=64 -G ROW_SHORT=4 -G N_C=64 -G COL_SHORT=3 -G N_D=64 -G DEPTH_SHORT=4 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_40_32_32: read_slang --top vx_array_count_formal -G N_R=64 -G ROW_SHORT=3 -G N_C=64 -G COL_SHORT=4 -G N_D=64 -G DEPTH_SHORT=4 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_40_40_32: read_slang --top vx_array_count_formal -G N_R=64 -G ROW_SHORT=3 -G N_C=64 -G COL_SHORT=3 -G N_D=64 -G DEPTH_SHORT=4 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
count_32_64_32: read_slang --top vx_array_count_formal -G N_R=64 -G ROW_SHORT=4 -G N_C=128 -G COL_SHORT=8 -G N_D=64 -G DEPTH_SHORT=4 vx_pkg.sv vx_array_row_base.sv vx_array_half_group.sv vx_array_region_start.sv vx_array_region_banks.sv vx_array_region_map.sv vx_array_count_formal.sv
# The row base tables of all instances are merged before prep, because the
# first check of prep takes half a minute on the unmerged tables.
opt_merge
maps: prep -top vx_array_map_formal
pairs: prep -top vx_array_once_formal
beat: prep -top vx_array_beat_formal
count: prep -top vx_array_count_formal

[files]
../../../rtl/vx_pkg.sv
../../../rtl/array/vx_array_row_base.sv
../../../rtl/array/vx_array_half_group.sv
../../../rtl/array/vx_array_region_start.sv
../../../rtl/array/vx_array_region_banks.sv
../../../rtl/array/vx_array_region_map.sv
../../../rtl/array/vx_array_beat_map.sv
../../../rtl/array/vx_array_gather.sv
../../../rtl/array/vx_array_scatter.sv
vx_array_map_formal.sv
vx_array_once_formal.sv
vx_array_beat_formal.sv
vx_array_count_formal.sv
