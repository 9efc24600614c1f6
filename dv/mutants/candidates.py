#!/usr/bin/env python3
# Mutation candidates: the logic lines of the units' RTL, one TSV row each (unit, class, file, line, text).
# Only lines whose text occurs once in their file, so a table row survives line moves.
import re
import sys
from pathlib import Path

UNITS = {
    "trl_in": ["trl_in.sv", "trl_in_module.sv"],
    "trl_mac": ["trl_mac.sv", "trl_mac_l1.sv", "trl_mac_l2.sv", "trl_mac_requant.sv"],
    "trl_fmt": ["trl_fmt.sv"],
    "trl_pack": ["trl_pack.sv", "trl_pack_alloc.sv", "trl_pack_frame.sv", "trl_pack_lane.sv"],
    "trl_fc": ["trl_fc.sv"],
    # SECDED coder and bank array sit in the context store only
    "trl_ctx": ["trl_ctx.sv", "trl_ctx_acc.sv", "trl_ctx_check.sv", "trl_ctx_clear.sv",
                "trl_ctx_commit.sv", "trl_ctx_scrub.sv", "trl_secded_enc.sv", "trl_secded_dec.sv",
                "trl_regarray.sv"],
    "trl_i2c": ["trl_i2c.sv", "trl_i2c_filter.sv", "trl_i2c_target.sv", "trl_regfile.sv",
                "trl_regfile_field.sv", "trl_regfile_*.sv"],
    "trl_health": ["trl_health.sv"],
}

DECL = re.compile(r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|inout|"
                  r"genvar|module|endmodule|import|function|endfunction|task|endtask|`|\)|\(|[a-z_]+_t\s)")
# Class by the assigned name's last field: data words first, then handshake, state and flag tokens,
# then the other data tokens, then the weaker control tokens.
DATA_WORDS = {"data", "wdata", "rdata", "word", "words", "latent", "latents", "sum", "crc", "syndrome",
              "product", "payload"}
STRONG_CONTROL = {"valid", "en", "state", "err", "trip", "hit", "clr", "clear", "ack", "req", "nack",
                  "strobe", "lock", "locked", "done", "busy", "sel", "armed", "quarantined", "mismatch",
                  "wrap", "wraps", "now", "known", "start", "stop", "fire", "accept", "refused", "commit",
                  "abort", "swap", "resync", "alarm", "sticky", "pending", "wanting", "served", "ovl",
                  "we", "wr", "load", "fsm", "event", "evt"}
DATA_TOKENS = {"data", "latent", "latents", "sum", "acc", "word", "words", "crc", "len", "value",
               "syndrome", "product", "bits", "rank", "count", "pedestal", "gain", "code", "bias",
               "weight", "shift", "frame", "desc", "payload", "remainder", "quanta", "fill", "level",
               "spare", "share", "deficit", "bc", "grant", "want", "used", "row", "col", "cell",
               "lane", "beat", "pattern", "meta", "xmeta", "fmeta", "parity", "check", "wdata", "rdata"}
CONTROL_TOKENS = {"state", "valid", "en", "busy", "done", "phase", "ph", "sel", "req", "ack", "start",
                  "stop", "armed", "quar", "quarantine", "quarantined", "locked", "lock", "err", "trip",
                  "wdog", "step", "cmd", "next", "mode", "clear", "clr", "fire", "hit", "ok", "refused",
                  "refuse", "nack", "strobe", "load", "wr", "we", "commit", "abort", "swap", "train",
                  "resync", "slot", "wraps", "wrap", "alarm", "sticky", "mask", "active", "pending",
                  "accept", "ovl", "wanting", "served", "first", "last", "mismatch", "ptr", "idx", "addr",
                  "timer", "left", "go", "run", "match", "kind", "bcr", "event", "evt", "set", "sof",
                  "link", "reset", "rst", "poison", "header", "only", "flag", "release", "target",
                  "bank", "copy", "scrub", "inc", "status", "select", "stage", "staging", "fsm"}


def strip_comment(line):
    return re.sub(r"//.*$", "", line).rstrip()


def is_logic(text):
    if not text or DECL.match(text):
        return False
    if text.startswith("."):  # port connection
        return False
    if re.match(r"^(end|begin|else\s*begin|else$|always_ff|always_comb|always_latch|initial|"
                r"for\s*\(|while|case\s*\(|unique|endcase|default:\s*begin$|return)", text):
        return False
    if "$error" in text or "$fatal" in text or "begin : g_" in text:  # elaboration checks
        return False
    if re.match(r"^(if|else if)\s*\(", text):
        return True
    if re.match(r"^[\w\[\]'.:, ]+:\s*\S", text) and not text.endswith("begin"):
        return True  # case item with its statement
    if re.match(r"^[\w'\]\[ ]+:\s*begin$", text):
        return True  # case item label
    return bool(re.search(r"(<=|[^=!<>]=[^=])", text))


def classify(text):
    if re.match(r"^(if|else if)\s*\(", text) or re.match(r"^[\w'\]\[ ]+:", text):
        return "control"
    lhs = re.split(r"<=|\|=|=", text.replace("assign ", ""), maxsplit=1)[0]
    field = re.sub(r"\[[^\]]*\]", "", lhs).strip().split(".")[-1]
    tokens = {t for t in re.split(r"[^a-z0-9]+|_", field.lower()) if t not in ("", "q", "d", "o", "i", "n", "ni")}
    if tokens & DATA_WORDS:
        return "datapath"
    if tokens & STRONG_CONTROL:
        return "control"
    if tokens & DATA_TOKENS:
        return "datapath"
    return "control" if tokens & CONTROL_TOKENS else "datapath"


def main(rtl_dir):
    rtl = Path(rtl_dir)
    for unit, patterns in UNITS.items():
        files = sorted({p for pat in patterns for p in rtl.glob(pat)})
        for path in files:
            lines = path.read_text().splitlines()
            body = path.read_text()
            skip = False
            in_function = False
            for number, raw in enumerate(lines, 1):
                text = strip_comment(raw).strip()
                if text.startswith("`ifndef SYNTHESIS"):
                    skip = True  # assertions
                if text.startswith("`endif") and skip:
                    skip = False
                    continue
                if re.match(r"^function\b", text):
                    # constant functions (int arguments, no logic ones) only build localparams
                    header = " ".join(strip_comment(l) for l in lines[number - 1:number + 2])
                    args = header.split("(", 1)[1] if "(" in header else ""
                    in_function = "input logic" not in args and not re.search(r"input \w+_[te]\b", args)
                if text.startswith("endfunction"):
                    in_function = False
                    continue
                if skip or in_function or not is_logic(text):
                    continue
                if body.count(text) != 1:
                    continue
                print(f"{unit}\t{classify(text)}\t{path.name}\t{number}\t{text}")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "rtl")
