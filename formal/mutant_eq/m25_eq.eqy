# M25 equivalence of bry_pack

[gold]
read_slang -D SYNTHESIS --top bry_pack_flat rtl/bry_pkg.sv rtl/if/bry_ax_if.sv rtl/if/bry_wstage_if.sv rtl/if/bry_rstage_if.sv rtl/if/bry_b_if.sv rtl/if/bry_payload_if.sv rtl/if/bry_peer_if.sv rtl/if/bry_link_if.sv rtl/bry_pack_pkg.sv rtl/bry_pack_select.sv rtl/bry_pack_slice.sv rtl/bry_pack.sv syn/bry_pack_flat.sv
hierarchy -top bry_pack_flat
proc
flatten
memory -nomap
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top bry_pack_flat rtl/bry_pkg.sv rtl/if/bry_ax_if.sv rtl/if/bry_wstage_if.sv rtl/if/bry_rstage_if.sv rtl/if/bry_b_if.sv rtl/if/bry_payload_if.sv rtl/if/bry_peer_if.sv rtl/if/bry_link_if.sv rtl/bry_pack_pkg.sv gate/bry_pack_select.sv rtl/bry_pack_slice.sv rtl/bry_pack.sv syn/bry_pack_flat.sv
hierarchy -top bry_pack_flat
proc
flatten
memory -nomap
memory_map
opt_clean

# Keep the second-stage valid flag and buffer index as state inside the partitions, so that
# the proof sees every load of the index together with the valid flag. The patterns also
# cover the nets of the same names in bry_pack and in the datapath slices.
[match *]
gold-nomatch u_pack.*sb_valid
gold-nomatch u_pack.*sb_buf

# One partition per signal, not per bit
[collect *]
join *

# Try a short induction first and a longer one where it does not close
[strategy quick]
use sby
depth 2
engine smtbmc bitwuzla

[strategy deep]
use sby
depth 6
engine smtbmc bitwuzla
