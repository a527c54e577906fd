#!/usr/bin/env python3
import pathlib
import sys

MUTANTS = {
    "m18": ("mkh_victim_eng", "vc_any_slot = 1'b0;", "vc_any_slot = 1'b1;"),
    "m21": ("mkh_trk_entry", "fix_ev_sent_reg <= 1'b1;", "fix_ev_sent_reg <= 1'b0;"),
    "m29": ("mkh_trk_entry", "fix_which_reg <= 1'b0;", "fix_which_reg <= 1'b1;"),
    "m71": ("mkh_trk_oarb", "assign idx_hi   = {IDX_W{1'b0}};", "assign idx_hi   = {IDX_W{1'b1}};"),
    "m81": ("mkh_plru", "victim_way = {WAY_W{1'b0}};", "victim_way = {WAY_W{1'b1}};"),
    "m83": ("mkh_ram_1r1w", "wr_data_row = {ROW_W{1'b0}};", "wr_data_row = {ROW_W{1'b1}};"),
    "m85": ("mkh_rr_arb", "mask_reg <= {N{1'b1}};", "mask_reg <= {N{1'b0}};"),
    "m113": ("mkh_snoop_eng", "wire tjob_vic = s_tjob_trk >= VIC_FIRST;", "wire tjob_vic = s_tjob_trk > VIC_FIRST;"),
    # a real fault beside M113, for the miter's check that it can fail
    "m113_read": ("mkh_snoop_eng", "wire issue_vic = issue_trk_reg >= VIC_FIRST;", "wire issue_vic = issue_trk_reg > VIC_FIRST;"),
    "m132": ("mkh_snoop_eng", "issue_new_reg <= 1'b0;", "issue_new_reg <= 1'b1;"),
    "m133": ("mkh_snoop_eng", "coarse_reg <= 1'b0;", "coarse_reg <= 1'b1;"),
    # a real fault beside M132 and M133: a coarse job starts with a full ack count
    "m129": ("mkh_snoop_eng", "acks_reg <= start_coarse ? {ACK_W{1'b0}} : start_acks;",
             "acks_reg <= start_coarse ? {ACK_W{1'b1}} : start_acks;"),
}


def main():
    root = pathlib.Path(__file__).resolve().parents[2]
    out = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else root / "build/mutproof/src"
    out.mkdir(parents=True, exist_ok=True)
    for name, (module, old, new) in MUTANTS.items():
        lines = (root / "rtl" / f"{module}.v").read_text().splitlines(keepends=True)
        hits = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(hits) != 1:
            sys.exit(f"{name}: expected one line '{old}' in {module}.v, found {len(hits)}")
        lines[hits[0]] = lines[hits[0]].replace(old, new)

        # The copy is renamed so that both versions can be read into one design.
        header = [i for i, text in enumerate(lines) if text.startswith(f"module {module} ")]
        if len(header) != 1:
            sys.exit(f"{name}: module header of {module} not found")
        lines[header[0]] = lines[header[0]].replace(module, f"{module}_{name}", 1)

        (out / f"{module}_{name}.v").write_text("".join(lines))
        print(f"{name}: {module}.v line {hits[0] + 1}: {old} -> {new}")


if __name__ == "__main__":
    main()
