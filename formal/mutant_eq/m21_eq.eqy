# M21 equivalence of bry_protect_rx

[gold]
read_slang -D SYNTHESIS --top bry_protect_rx_flat rtl/bry_pkg.sv rtl/bry_fec_pkg.sv rtl/if/bry_flit_if.sv rtl/if/bry_wire_if.sv rtl/if/bry_event_if.sv rtl/bry_crc32.sv rtl/bry_rs_syndrome.sv rtl/bry_rs_locate.sv rtl/bry_protect_rx_syndrome.sv rtl/bry_protect_rx_correct.sv rtl/bry_protect_rx_check.sv rtl/bry_protect_rx.sv syn/bry_protect_rx_flat.sv
hierarchy -top bry_protect_rx_flat
proc
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS --top bry_protect_rx_flat rtl/bry_pkg.sv rtl/bry_fec_pkg.sv rtl/if/bry_flit_if.sv rtl/if/bry_wire_if.sv rtl/if/bry_event_if.sv rtl/bry_crc32.sv rtl/bry_rs_syndrome.sv rtl/bry_rs_locate.sv rtl/bry_protect_rx_syndrome.sv gate/bry_protect_rx_correct.sv rtl/bry_protect_rx_check.sv rtl/bry_protect_rx.sv syn/bry_protect_rx_flat.sv
hierarchy -top bry_protect_rx_flat
proc
flatten
opt_clean

# Keep the valid and bad flags of the locate, correct and CRC stages as state inside the
# partitions. Matched flags would be cut apart, and the proof would lose the valid flag that
# travels with each bad flag. The patterns also take the port names of the fixed flags, which
# run between u_correct and u_check.
[match *]
gold-nomatch u_rx.*found_valid
gold-nomatch u_rx.*found_missing
gold-nomatch u_rx.*fixed_valid
gold-nomatch u_rx.*fixed_bad
gold-nomatch u_rx.*check_valid
gold-nomatch u_rx.*check_bad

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
