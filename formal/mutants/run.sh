#!/bin/sh
set -eu
cd "$(dirname "$0")/../.."
out=build/mutproof

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR=/tmp

python3 formal/mutants/make_mutants.py "$out/src"

# M18
sby -f -d "$out/m18_victim" formal/mutants/m18_victim.sby
for task in small default max; do
  sby -f -d "$out/enc_slot_$task" formal/mutants/enc_slot.sby "$task"
done
sby -f -d "$out/dir_ptr_slot_bmc" formal/mutants/dir_env.sby ptr_slot_bmc
sby -f -d "$out/dir_ptr_slot_cover" formal/mutants/dir_env.sby ptr_slot_cover

# M21 AND M29
sby -f -d "$out/dir_remove_result" formal/mutants/dir_env.sby remove_result
sby -f -d "$out/oarb_payload" formal/mutants/oarb_payload.sby
for task in m21 m29 m29_strict; do
  sby -f -d "$out/$task" formal/mutants/fix_entry.sby "$task"
done

# M71
for task in direct staged wide; do
  sby -f -d "$out/oarb_one_class_$task" formal/mutants/oarb_one_class.sby "$task"
done

# M81
for task in ways2 ways4 ways8 ways16; do
  sby -f -d "$out/plru_start_$task" formal/mutants/plru_start.sby "$task"
done

# M83
for task in dbuf_min dir_min dir_default dir_max dir_pnr job_default job_max; do
  sby -f -d "$out/ram_pad_$task" formal/mutants/ram_pad.sby "$task"
done

# M85
for task in n2 n3 n4 n16; do
  sby -f -d "$out/arb_reset_$task" formal/mutants/arb_reset.sby "$task"
done

# M113
for task in min default read_fault read_fault_default; do
  sby -f -d "$out/snoop_vic_job_$task" formal/mutants/snoop_vic_job.sby "$task"
done

# M132 AND M133
for task in m132 m132_default m133 m133_default count_fault; do
  sby -f -d "$out/snoop_idle_$task" formal/mutants/snoop_idle.sby "$task"
done
