#!/usr/bin/env python3
"""Candidate lines, operator choice and application for the mutant table."""

import argparse
import functools
import hashlib
import re
import sys
from pathlib import Path

OPERATORS_FILE = Path(__file__).with_name("operators.txt")

# Signals that carry samples, delays, sums or table payload. Every other
# target is control. A line without a target (an if, a continuation of a
# condition) is datapath when it reads one of these.
DATAPATH = {
    "nbf_crc32": "value crc_o",
    "nbf_delay_beam": "bnd_d bnd_q codes_d codes_q codes_o",
    "nbf_delay_lane": "magnitude index index_up index_down fraction carry limited tau_d tau_q "
    "tau_next_d tau_next_q next_tau0_q next_unit_q next_dir_q unit_q dir_q step_o tau_o",
    "nbf_fifo": "mem_q data_o",
    "nbf_ingest": "sample_raw_q sample_over_q raw previous written smp_data_q smp_data_o",
    "nbf_interp_engine": "coef_q tap_q weight_pipe_q product_q pair_sum_q acc acc_shifted interp_q "
    "apod_q apod_rounded contrib_q contrib_o lane_taps lane_phase lane_weight next_weight_q weight_q",
    "nbf_lane_reader": "fifo_q window_q window_d taps_o sample0 sample1 push_data head_pair",
    "nbf_sample_mem": "even_q wr_word_q a_rdata_q b_rdata_q",
    "nbf_stream_out": "word fifo_in.data m_axis_tdata_o",
    "nbf_sum": "entries active_bits included_bits num_active num_included recip_index recip_q "
    "num_active_q sum1_q sum2_q gain_q part_low_q part_high_q product_q shift_amount shifted_q "
    "rounded sample_q sample beat_q beat_data_o",
    "nbf_sum_tree": "node sum sum_o",
    "nbf_tf_buffers": "code1_relative_q code1_reversed code1_mirrored code2_direct_q code2_mirror_q "
    "code2_direct_shifted code2_mirror_shifted code3_direct_q code3_mirror_q code_wr_data "
    "bound1_row_data_q codes_low_q bound_row_q seg_codes_o seg_bnd_o",
    "nbf_tf_parser": "s1_data_q s2_data_q param field code_masked code_low_q code_relative_o lp_o "
    "bnd_fields_o crc_q",
    # Transmit: element delays, waveform steps and levels, CRC, descriptor fields, counters
    "nbf_tx_array": "last_step_q",
    "nbf_tx_channel": "delay_d delay_q step_d step_q hold_d hold_q step_done level_d level_q request "
    "out_d pos_q neg_q clamp_q clamp_left_d clamp_left_q tx_pos_o tx_neg_o tx_clamp_o",
    "nbf_tx_check": "crc_q crc_bad_q dead_time candidate pair_max beat_delay beat_delay_q delay_max_q "
    "gap next.length next.drive next.separation walk_count_q margin_q span_base_q span_o",
    "nbf_tx_fetch": "last_event next.frame next.event_no fetch_addr_q araddr_q m_axi_araddr_o "
    "m_axi_arlen_o beat_q count_left count_d count_q info_d info_w wave_w elements_w",
    "nbf_tx_regs": "raw effective.events effective.dead_time effective.sync_timeout floor shadow_q.base shadow_q.stride "
    "cnt_index cnt_step_max count_q log_count_kept log_write_ptr log_head_q log_tail_q log_count_q "
    "log_lost_q",
    "nbf_tx_seq": "cur_frame_d cur_event_d timer_d rx_timer_d flight_d slot_interval last_event_q "
    "last_frame_q rx_load_q",
    # I/Q and color flow: samples, phases, coefficients, products, sums, estimates, register
    # values and counters
    "nbf_flow_cordic": "x_i y_i x_q y_q z_q x_o z_o",
    "nbf_flow_corr": "wall_filter product coef samples_q issue_x entry_read history_wdata wf_y_i wf_y_q "
    "ac_power_q ac_cross_re_q ac_cross_im_q r0_full r1_re_full r1_im_full r0_over r1_re_over "
    "r1_im_over r0_next r1_re_next r1_im_next nw_r0_q nw_r1_re_q nw_r1_im_q sums_wdata wdata sum_o",
    "nbf_flow_decimator": "coef_sel coef_q lane_sample sample_o",
    "nbf_flow_estimator": "normalize clamp_log history_q history term av1_r0_q av1_r1_re_q av1_r1_im_q "
    "av2_r0_q av2_r1_re_q av2_r1_im_q nm1_r1_re_q nm1_r1_im_q nm1_abs_re_q nm1_abs_im_q either lead "
    "nm2_lead_q nm2_r1_re_q nm2_r1_im_q log_r0_wide range_log log_r0_calc log_r0 side_d.scale "
    "side_d.log_r0 nm3_x_q nm3_y_q phase_round phase_q log_x_wide scale_log log_r1_calc "
    "result.phase result.log_r0 result.log_r1 out_est_q est_o",
    "nbf_flow_fir_lane": "operand_q quadrature_q product_q chain sum next acc_i_q acc_q_q finished_q "
    "rounded_q clipped held_i_q sample_out_q sample_o",
    "nbf_flow_framer": "head_data data_masked data_o",
    "nbf_flow_log2": "value_i lead frac lead_q frac_q nonzero_q log_o",
    "nbf_flow_mixer": "demod_freq phase_q index_q quadrant offset direct mirror table_addr table_value "
    "table_pos cos_lookup minus_sin_lookup next_cos_q factor_q minus_sin_q x_q product_q i_q sample_q "
    "sample_o",
    "nbf_flow_output": "delay_in lanes second_data_q beat_d.data beat_q count_q m_axis_tdata_o",
    "nbf_flow_regs": "strobed magnitude wall_sum window_end effective read_data read_data_q prdata_o "
    "shadow_q coef_shadow_q frame_q coef_q cnt_index cnt_value cnt_step_max count_q log_count_kept "
    "log_write_ptr log_head_q log_tail_q log_count_q log_lost_q",
    "nbf_flow_remainder": "trial shift_d rem_d shift_q rem_q divisor_q quotient_o remainder_o",
}
DATAPATH = {unit: set(names.split()) for unit, names in DATAPATH.items()}

# Unit testbenches
UNIT_TESTS = {
    "nbf_sample_mem": "dv/unit/sample_mem/run.sh",
    "nbf_lane_reader": "dv/unit/sample_mem/run.sh",
    "nbf_delay_gen": "dv/unit/delay_gen/run.sh",
    "nbf_delay_beam": "dv/unit/delay_gen/run.sh",
    "nbf_delay_lane": "dv/unit/delay_gen/run.sh",
}
# Top-level test most likely to reach a line: unit, line pattern, test. The
# first match wins and random_mix takes the rest.
TOP_RULES = [
    ("nbf_crc32", "", "crc_timing"),
    ("nbf_fifo", "", "back_to_back"),
    ("nbf_interp_engine", r"sat|Interp(Max|Min)", "coherent_sat"),
    ("nbf_interp_engine", r"start|active", "dynamic_aperture"),
    ("nbf_interp_engine", "", "random_mix"),
    ("nbf_interp", r"mirror|mchan|mbeams", "half_full"),
    ("nbf_interp", "", "aperture"),
    ("nbf_sum", r"sat|Sample(Max|Min)", "coherent_sat"),
    ("nbf_sum", "", "random_mix"),
    ("nbf_sum_tree", "", "clean_b4"),
    ("nbf_line_ctrl", r"watchdog", "late_trigger"),
    ("nbf_line_ctrl", r"tf_|fetch|table", "crc_timing"),
    ("nbf_line_ctrl", r"frame|commit", "aperture"),
    ("nbf_line_ctrl", "", "back_to_back"),
    ("nbf_line_fetch", "", "crc_timing"),
    ("nbf_line_timing", r"shift|excl", "random_mix"),
    ("nbf_line_timing", "", "back_to_back"),
    ("nbf_stream_out", "", "back_to_back"),
    ("nbf_table_fetch", "", "crc_timing"),
    ("nbf_tf_reader", "", "segments_512"),
    ("nbf_tf_parser", r"crc", "crc_timing"),
    ("nbf_tf_parser", r"bnd|bound", "segments_512"),
    ("nbf_tf_parser", "", "half_full"),
    ("nbf_tf_buffers", r"bnd|bound", "boundary_runs"),
    ("nbf_tf_buffers", "", "half_full"),
]

# The same for the transmit block, whose test list names its own tests. The
# first match wins and normal_frame takes the rest.
TX_TOP_RULES = [
    ("nbf_tx_array", r"step", "longest_wave"),
    ("nbf_tx_array", "", "normal_frame"),
    ("nbf_tx_channel", r"delay", "longest_delay"),
    ("nbf_tx_channel", r"hold|step", "longest_wave"),
    ("nbf_tx_channel", r"level|pos|neg|request", "invert"),
    ("nbf_tx_channel", "", "normal_frame"),
    ("nbf_tx_check", r"crc", "crc_errors"),
    ("nbf_tx_check", r"axi_error|beat_error", "axi_errors"),
    ("nbf_tx_check", r"framing|beat_last|last_q", "rlast_framing"),
    ("nbf_tx_check", r"align", "align_odd"),
    ("nbf_tx_check", "", "format_rules"),
    ("nbf_tx_fetch", r"addr|stride|frame|event|repeats", "frame_repeat"),
    ("nbf_tx_fetch", r"head|complete|free|slot", "desc_ready_edge"),
    ("nbf_tx_fetch", "", "axi_stress"),
    ("nbf_tx_seq", r"sync|early|external|timeout|window|defer|want", "external_sync"),
    ("nbf_tx_seq", r"align|sample", "align_grid"),
    ("nbf_tx_seq", r"stop|final", "repeat_forever_stop"),
    ("nbf_tx_seq", r"commit|pending|switch|restart", "commit_running"),
    ("nbf_tx_seq", r"repeats|last_frame|last_event|limited|cur_frame|cur_event", "frame_repeat"),
    ("nbf_tx_seq", r"missing|not_ready|late|head", "first_slot_fallback"),
    ("nbf_tx_seq", "", "normal_frame"),
    ("nbf_tx_regs", r"sync_timeout", "external_sync"),
    ("nbf_tx_regs", r"dead_time|max_on", "format_rules"),
    ("nbf_tx_regs", r"commit|stop|enable", "commit_running"),
    ("nbf_tx_regs", "", "normal_frame"),
]

# The same for the I/Q and color-flow processor. The first match wins and
# mixed_frames takes the rest.
FLOW_TOP_RULES = [
    ("nbf_flow_mixer", "", "bmode_frames"),
    ("nbf_flow_fir_lane", r"clip|sat|Sample(Max|Min)|rounded", "mixed_frames"),
    ("nbf_flow_fir_lane", "", "bmode_frames"),
    ("nbf_flow_decimator", r"tail|partial|blocks|eol", "back_to_back"),
    ("nbf_flow_decimator", r"sat", "mixed_frames"),
    ("nbf_flow_decimator", "", "bmode_frames"),
    ("nbf_flow_corr", r"sat", "mixed_frames"),
    ("nbf_flow_corr", r"defer|sums_due|read_req|write|issue", "throughput"),
    ("nbf_flow_corr", r"limit|out_send", "f3_short_member"),
    ("nbf_flow_corr", r"fresh|pkt_iq", "f1_gap_packets"),
    ("nbf_flow_corr", "", "flow_ensembles"),
    ("nbf_flow_estimator", r"sat", "mixed_frames"),
    ("nbf_flow_estimator", r"eol", "back_to_back"),
    ("nbf_flow_estimator", "", "flow_ensembles"),
    ("nbf_flow_cordic", "", "flow_ensembles"),
    ("nbf_flow_log2", "", "flow_ensembles"),
    ("nbf_flow_remainder", "", "f2_reset_align"),
    ("nbf_flow_framer", r"gap|last_no|head_no", "line_gaps"),
    ("nbf_flow_framer", r"lost|running_fall", "enable_toggle"),
    ("nbf_flow_framer", r"long|beats_q|MaxBeats", "long_lines"),
    ("nbf_flow_framer", r"invalid|up_flags|acc_up|head_flags", "invalid_members"),
    ("nbf_flow_framer", r"short|limit|cover", "f3_short_member"),
    ("nbf_flow_framer", r"owe|room|pairs|in_window|tail|completes|extra|fifo_count|push_i",
     "output_stalls"),
    ("nbf_flow_framer", r"apply|commit|frame_start", "commits"),
    ("nbf_flow_framer", r"check_numbers", "numbers_unchecked"),
    ("nbf_flow_framer", r"enable|hold", "enable_toggle"),
    ("nbf_flow_framer", r"idle|age_", "f5_disable_commit"),
    ("nbf_flow_framer", r"rem_|job|align|origin|frame_len", "f2_reset_align"),
    ("nbf_flow_framer", r"member|packet|fresh|proc|damaged|open", "f1_gap_packets"),
    ("nbf_flow_framer", r"sub_q|groups|win_", "f4_order"),
    ("nbf_flow_framer", r"lane|beams", "bmode_frames"),
    ("nbf_flow_output", r"second|lanes|beams", "bmode_frames"),
    ("nbf_flow_output", r"fifo|tvalid|tready", "output_stalls"),
    ("nbf_flow_output", r"est_", "flow_ensembles"),
    ("nbf_flow_output", r"delay|queue", "f4_order"),
    ("nbf_flow_regs", r"irq|log_|cnt_|count|damaged|line_done|last_", "regs_irq_log"),
    ("nbf_flow_regs", r"legal|wall_sum|window_end|magnitude|reject|error", "illegal_commits"),
    ("nbf_flow_regs", r"commit|pending|apply|refused", "commits"),
    ("nbf_flow_regs", r"enable|check_numbers", "enable_toggle"),
    ("nbf_flow_regs", r"beams_log2|decim_log2", "bmode_frames"),
    ("nbf_flow_regs", r"range_log2|wall_coef", "flow_ensembles"),
    ("nbf_flow_regs", "", "regs_access"),
]

# Per block: rules, the test for lines no rule names, and the id and test prefixes
BLOCKS = {
    "rx": (TOP_RULES, "random_mix", "m", "top"),
    "tx": (TX_TOP_RULES, "normal_frame", "t", "tx"),
    "flow": (FLOW_TOP_RULES, "mixed_frames", "f", "flow"),
}

KEYWORDS = {
    "begin", "end", "else", "if", "case", "unique", "priority", "default", "assign", "return",
    "for", "always_ff", "always_comb", "always", "posedge", "negedge", "or", "endcase",
}

TOKEN_RE = re.compile(
    r"""
    (?P<ws>\s+)
  | (?P<str>"(?:\\.|[^"\\])*")
  | (?P<num>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+
           | '[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+
           | \d[\d_]*)
  | (?P<fill>'[01xXzZ](?!\w))
  | (?P<tick>')
  | (?P<ident>[A-Za-z_][\w$]*|\$[A-Za-z_]\w*|`[A-Za-z_]\w*)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\+=|-=|\|->|\|=>|->|::
           |\+\+|--|[-+*/%&|^~!<>=?:;,.()\[\]{}@\#])
    """,
    re.X,
)

BINARY_PREC = {
    "||": 1, "&&": 2, "|": 3, "^": 4, "&": 5, "==": 6, "!=": 6, "<": 7, "<=": 7, ">": 7,
    ">=": 7, "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "+": 9, "-": 9, "*": 10, "/": 10, "%": 10,
}
DROPPABLE = {"+", "-", "&", "|", "^", "&&", "||"}
CLOSERS = {"(": ")", "[": "]", "{": "}"}
DECL_TYPES = {"logic", "wire", "reg", "bit", "int", "integer", "genvar", "localparam", "parameter",
              "typedef", "input", "output", "inout"}


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.protected = False
        self.in_bracket = False


def tokenize(code):
    tokens = []
    pos = 0
    while pos < len(code):
        match = TOKEN_RE.match(code, pos)
        if not match:
            raise ValueError(f"cannot tokenize at {code[pos:]!r}")
        if match.lastgroup != "ws":
            tokens.append(Token(match.lastgroup, match.group(), pos))
        pos = match.end()
    return tokens


def strip_comment(line, in_block):
    """Code part of a line and whether a block comment is still open."""
    out = []
    i = 0
    in_string = False
    while i < len(line):
        if in_block:
            close = line.find("*/", i)
            if close < 0:
                return "".join(out), True
            i = close + 2
            in_block = False
            continue
        ch = line[i]
        if in_string:
            out.append(ch)
            if ch == "\\" and i + 1 < len(line):
                out.append(line[i + 1])
                i += 2
                continue
            if ch == '"':
                in_string = False
            i += 1
            continue
        if ch == '"':
            in_string = True
            out.append(ch)
            i += 1
            continue
        if line.startswith("//", i):
            break
        if line.startswith("/*", i):
            in_block = True
            i += 2
            continue
        out.append(ch)
        i += 1
    return "".join(out).rstrip(), in_block


def operand_end(tok):
    return tok.kind in ("num", "fill", "str") or tok.text in (")", "]", "}") or (
        tok.kind == "ident" and tok.text not in KEYWORDS
    )


def match_close(tokens, index):
    """Index of the bracket that closes tokens[index], or None on this line."""
    opener = tokens[index].text
    closer = CLOSERS[opener]
    depth = 0
    for k in range(index, len(tokens)):
        if tokens[k].text == opener:
            depth += 1
        elif tokens[k].text == closer:
            depth -= 1
            if depth == 0:
                return k
    return None


def match_open(tokens, index):
    closer = tokens[index].text
    opener = {v: k for k, v in CLOSERS.items()}[closer]
    depth = 0
    for k in range(index, -1, -1):
        if tokens[k].text == closer:
            depth += 1
        elif tokens[k].text == opener:
            depth -= 1
            if depth == 0:
                return k
    return None


def primary_start(tokens, index):
    """Start of the cast width or replication count that ends at tokens[index]."""
    tok = tokens[index]
    if tok.text == ")":
        return match_open(tokens, index)
    if tok.kind in ("ident", "num"):
        k = index
        while k >= 2 and tokens[k - 1].text in (".", "::") and tokens[k - 2].kind == "ident":
            k -= 2
        return k
    return None


def primary_end(tokens, index):
    """End index (inclusive) of the primary starting at tokens[index], or None."""
    k = index
    while k < len(tokens) and tokens[k].text in ("!", "~", "-", "+") and tokens[k].kind == "op":
        k += 1
    if k >= len(tokens):
        return None
    tok = tokens[k]
    if tok.text in ("(", "{"):
        k = match_close(tokens, k)
    elif tok.kind in ("ident", "num", "fill", "str"):
        pass
    else:
        return None
    if k is None:
        return None
    while k + 1 < len(tokens):
        nxt = tokens[k + 1]
        if nxt.text in ("[", "(") and operand_end(tokens[k]):
            k = match_close(tokens, k + 1)
        elif nxt.kind == "tick" and k + 2 < len(tokens) and tokens[k + 2].text == "(":
            k = match_close(tokens, k + 2)
        elif nxt.text == "." and k + 2 < len(tokens) and tokens[k + 2].kind == "ident":
            k += 2
        else:
            break
        if k is None:
            return None
    return k


class Line:
    """One source line with its tokens, assignments and protected regions."""

    def __init__(self, text, continuation=False):
        self.text = text
        self.code, _ = strip_comment(text, False)
        self.tokens = tokenize(self.code)
        self.continuation = continuation
        self.assignments = []  # (lhs start index, operator index, rhs end index or None)
        self.mark()

    def mark(self):
        tokens = self.tokens
        bracket = 0
        for tok in tokens:
            if tok.text == "[":
                bracket += 1
            tok.in_bracket = bracket > 0
            if tok.text == "]":
                bracket -= 1

        # Case labels and assignment-pattern keys are left alone
        for k, tok in enumerate(tokens):
            if tok.text == ":" and not tok.in_bracket:
                before = tokens[:k]
                if before and all(t.kind in ("num", "ident", "fill") or t.text == "," for t in before):
                    if "?" not in [t.text for t in before]:
                        for t in before:
                            t.protected = True
                        tok.protected = True

        # Widths of casts and replication counts
        for k, tok in enumerate(tokens):
            if tok.kind == "tick" and k > 0:
                start = primary_start(tokens, k - 1)
                if start is not None:
                    for t in tokens[start:k]:
                        t.protected = True
            if tok.text == "{" and k > 0 and operand_end(tokens[k - 1]) and tokens[k - 1].text != "}":
                start = primary_start(tokens, k - 1)
                if start is not None:
                    for t in tokens[start:k]:
                        t.protected = True

        # Assignments: the target is protected
        for k, tok in enumerate(tokens if not self.continuation else []):
            if tok.text not in ("=", "<=", "+=", "-="):
                continue
            depth = sum(1 if t.text in "([{" else -1 if t.text in ")]}" else 0
                        for t in tokens[:k] if t.kind == "op" and t.text in "()[]{}")
            if depth != 0 and tok.text == "<=":
                continue
            j = k - 1
            while j >= 0:
                t = tokens[j]
                if t.text in ("]", "}"):
                    j2 = match_open(tokens, j)
                    if j2 is None:
                        break
                    j = j2 - 1
                    continue
                if t.kind == "ident" and t.text not in KEYWORDS:
                    j -= 1
                    continue
                if t.text == "." and j > 0:
                    j -= 1
                    continue
                break
            lhs_start = j + 1
            if lhs_start == k:
                continue
            boundary = tokens[j] if j >= 0 else None
            if tok.text == "<=" and boundary is not None and boundary.text not in (
                    ";", ":", ")", "begin", "else", "assign"):
                continue
            if tok.text == "<=" and boundary is not None and boundary.text == ")":
                opened = match_open(tokens, j)
                if opened is None or opened == 0 or tokens[opened - 1].text != "if":
                    continue
            for t in tokens[lhs_start:k + 1]:
                t.protected = True
            rhs_end = None
            for m in range(k + 1, len(tokens)):
                if tokens[m].text == ";":
                    rhs_end = m
                    break
            self.assignments.append((lhs_start, k, rhs_end))

    def target(self):
        if not self.assignments:
            return None
        lhs_start, op_index, _ = self.assignments[0]
        return "".join(t.text for t in self.tokens[lhs_start:op_index] if not t.in_bracket
                       and t.text not in ("[", "]"))

    def idents(self):
        return {t.text for t in self.tokens if t.kind == "ident"}

    def free(self, tok):
        return not tok.protected and not tok.in_bracket

    def splice(self, start, end, new):
        """Line with code characters start..end replaced."""
        return self.text[:start] + new + self.text[end:]


def bit_widths(lines):
    """Signals declared in a file: name -> (packed dims, unpacked dims)."""
    decl = re.compile(r"^\s*(?:input|output|inout)?\s*(?:logic|wire|reg|bit)\s+(?:signed\s+)?"
                      r"(?P<packed>(?:\[[^\]]*\]\s*)*)(?P<names>[^;=()]+?)\s*[;,]?\s*$")
    widths = {}
    for text in lines:
        code, _ = strip_comment(text, False)
        match = decl.match(code)
        if not match:
            continue
        packed = match.group("packed").count("[")
        for item in match.group("names").split(","):
            item = item.strip()
            name = re.match(r"[A-Za-z_]\w*", item)
            if name:
                widths[name.group()] = (packed, item.count("["))
    return widths


# Operators: each returns a list of new lines, one per site
def op_swap(line, table):
    out = []
    for tok in line.tokens:
        if tok.kind == "op" and tok.text in table and line.free(tok):
            out.append(line.splice(tok.start, tok.end, table[tok.text]))
    return out


def binary_sites(line, ops):
    sites = []
    for k, tok in enumerate(line.tokens):
        if tok.kind == "op" and tok.text in ops and line.free(tok) and k > 0 and operand_end(line.tokens[k - 1]):
            sites.append(k)
    return sites


def op_add_sub(line, _widths):
    return [line.splice(line.tokens[k].start, line.tokens[k].end, "-" if line.tokens[k].text == "+" else "+")
            for k in binary_sites(line, {"+", "-"})]


def op_eq_ne(line, _widths):
    return op_swap(line, {"==": "!=", "!=": "=="})


def op_lt_le(line, _widths):
    return op_swap(line, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def op_and_or(line, _widths):
    return [line.splice(line.tokens[k].start, line.tokens[k].end, "|" if line.tokens[k].text == "&" else "&")
            for k in binary_sites(line, {"&", "|"})]


def op_land_lor(line, _widths):
    return op_swap(line, {"&&": "||", "||": "&&"})


def op_invert_if(line, _widths):
    out = []
    tokens = line.tokens
    for k, tok in enumerate(tokens):
        if tok.text == "if" and k + 1 < len(tokens) and tokens[k + 1].text == "(":
            close = match_close(tokens, k + 1)
            if close is None:
                continue
            inner = line.code[tokens[k + 1].end:tokens[close].start]
            out.append(line.splice(tokens[k + 1].end, tokens[close].start, f"!({inner})"))
    return out


def literal_value(text):
    """(width, base, digits, value) of a number token, or None when it has x, z or ?."""
    match = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width = int(match.group(1).replace("_", "")) if match.group(1) else None
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        digits = match.group(4).replace("_", "")
        try:
            return width, match.group(2) + match.group(3), digits, int(digits, base)
        except ValueError:
            return None
    if re.fullmatch(r"\d[\d_]*", text):
        return None, None, text.replace("_", ""), int(text.replace("_", ""))
    return None


def format_literal(width, base, digits, value):
    if base is None:
        return str(value)
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base[-1].lower()]
    text = ""
    number = value
    while True:
        text = "0123456789abcdef"[number % radix] + text
        number //= radix
        if number == 0:
            break
    if radix != 10:
        text = text.rjust(len(digits), "0")
    if base[-1].isupper():
        text = text.upper()
    prefix = str(width) if width is not None else ""
    return f"{prefix}'{base}{text}"


def op_const(line, delta):
    out = []
    for tok in line.tokens:
        if tok.kind != "num" or not line.free(tok):
            continue
        parsed = literal_value(tok.text)
        if parsed is None:
            continue
        width, base, digits, value = parsed
        new = value + delta
        if new < 0 or (width is not None and new >= (1 << width)):
            continue
        out.append(line.splice(tok.start, tok.end, format_literal(width, base, digits, new)))
    return out


def op_const_inc(line, _widths):
    return op_const(line, 1)


def op_const_dec(line, _widths):
    return op_const(line, -1)


def op_drop_term(line, _widths):
    out = []
    tokens = line.tokens
    for k in binary_sites(line, DROPPABLE):
        end = primary_end(tokens, k + 1)
        if end is None:
            continue
        nxt = tokens[end + 1] if end + 1 < len(tokens) else None
        if nxt is not None and nxt.text not in (";", ",", ")", "]", "}", "?", ":"):
            if BINARY_PREC.get(nxt.text, 99) > BINARY_PREC[tokens[k].text]:
                continue
        # Keep the spacing of the rest of the line
        start = tokens[k].start
        while start > 0 and line.code[start - 1] == " ":
            start -= 1
        out.append(line.splice(start, tokens[end].end, ""))
    return out


def op_swap_ternary(line, _widths):
    out = []
    tokens = line.tokens
    for k, tok in enumerate(tokens):
        if tok.text != "?" or not line.free(tok):
            continue
        depth = 0
        nested = 0
        colon = None
        for m in range(k + 1, len(tokens)):
            text = tokens[m].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and text == "?":
                nested += 1
            elif depth == 0 and text == ":":
                if nested == 0:
                    colon = m
                    break
                nested -= 1
        if colon is None:
            continue
        depth = 0
        end = None
        for m in range(colon + 1, len(tokens)):
            text = tokens[m].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
                if depth < 0:
                    end = m
                    break
            elif depth == 0 and text in (";", ","):
                end = m
                break
        if end is None or colon == k + 1 or end == colon + 1:
            continue
        first = line.code[tok.end:tokens[colon].start].strip()
        second = line.code[tokens[colon].end:tokens[end].start].strip()
        if first == second:
            continue
        out.append(line.splice(tok.end, tokens[end].start, f" {second} : {first}"))
    return out


def one_bit_target(line, widths, lhs_start, op_index):
    tokens = line.tokens[lhs_start:op_index]
    if not tokens or tokens[0].kind != "ident" or tokens[0].text not in widths:
        return False
    packed, unpacked = widths[tokens[0].text]
    selects = 0
    k = 1
    while k < len(tokens):
        if tokens[k].text != "[":
            return False
        close = match_close(tokens, k)
        if close is None or any(t.text in (":", "+:", "-:") for t in tokens[k:close]):
            return False
        selects += 1
        k = close + 1
    return selects == packed + unpacked


def op_force(line, widths, value):
    out = []
    for lhs_start, op_index, rhs_end in line.assignments:
        if rhs_end is None or not one_bit_target(line, widths, lhs_start, op_index):
            continue
        rhs = line.code[line.tokens[op_index].end:line.tokens[rhs_end].start].strip()
        if rhs == value:
            continue
        out.append(line.splice(line.tokens[op_index].end, line.tokens[rhs_end].start, f" {value}"))
    return out


def op_force_0(line, widths):
    return op_force(line, widths, "1'b0")


def op_force_1(line, widths):
    return op_force(line, widths, "1'b1")


OPERATORS = {
    "add-sub": op_add_sub,
    "eq-ne": op_eq_ne,
    "lt-le": op_lt_le,
    "and-or": op_and_or,
    "land-lor": op_land_lor,
    "invert-if": op_invert_if,
    "const-inc": op_const_inc,
    "const-dec": op_const_dec,
    "drop-term": op_drop_term,
    "swap-ternary": op_swap_ternary,
    "force-0": op_force_0,
    "force-1": op_force_1,
}


def read_operators():
    names = []
    for text in OPERATORS_FILE.read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            name = text.split("\t")[0].strip()
            if name not in OPERATORS:
                sys.exit(f"unknown operator {name} in {OPERATORS_FILE}")
            names.append(name)
    return names


def mutations(line, widths, names):
    """Operator name -> distinct new lines that differ from the old one."""
    found = {}
    for name in names:
        news = []
        for new in OPERATORS[name](line, widths):
            if new != line.text and new not in news:
                news.append(new)
        if news:
            found[name] = news
    return found


@functools.lru_cache(maxsize=None)
def candidates(path):
    """Candidate lines of one RTL file as (line number, class, Line, mutations)."""
    unit = Path(path).stem
    lines = Path(path).read_text().splitlines()
    widths = bit_widths(lines)
    names = read_operators()
    datapath = DATAPATH.get(unit, set())
    result = []

    own_targets = []
    for text in lines:
        try:
            own_targets.append(Line(text).target())
        except ValueError:
            own_targets.append(None)

    in_block = False
    conditions = []  # per open `if: whether the current branch is simulation only
    in_header = False
    header_depth = 0
    paren_skip = 0  # open parens of a macro call or port connection
    reset_depth = 0
    reset_single = False
    typedef_open = False
    open_depth = 0  # brackets left open by the statement so far
    target_open = False
    target = None

    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()

        # Code under `ifndef SYNTHESIS is for simulation only
        directive = re.match(r"`(ifndef|ifdef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifndef", "ifdef"):
                conditions.append((kind, name, kind == "ifndef" and name == "SYNTHESIS"))
            elif kind in ("else", "elsif") and conditions:
                first, macro, _ = conditions[-1]
                conditions[-1] = (first, macro, first == "ifdef" and macro == "SYNTHESIS")
            elif kind == "endif" and conditions:
                conditions.pop()
            continue
        if any(skip for _, _, skip in conditions):
            continue
        if not stripped or (stripped.startswith("`") and not stripped.startswith("`NBF")):
            continue

        balance = stripped.count("(") - stripped.count(")")

        # Module header with its parameter and port lists
        if re.match(r"(module|interface|package)\b", stripped):
            in_header = True
            header_depth = 0
        if in_header:
            header_depth += balance
            if header_depth <= 0 and stripped.endswith(");"):
                in_header = False
            continue

        # Typedef bodies
        if typedef_open:
            typedef_open = "}" not in stripped
            continue
        if stripped.startswith("typedef") and "{" in stripped and "}" not in stripped:
            typedef_open = True
            continue

        # Assertion macro calls and port connections, possibly over several lines
        if paren_skip > 0:
            paren_skip += balance
            continue
        if stripped.startswith("`NBF_") or stripped.startswith("."):
            paren_skip = max(balance, 0)
            continue

        # Reset branches hold reset values only
        if reset_single:
            reset_single = False
            continue
        if reset_depth > 0:
            rest = ""
            for word in re.finditer(r"\b(begin|end)\b", stripped):
                reset_depth += 1 if word.group() == "begin" else -1
                if reset_depth == 0:
                    rest = stripped[word.end():]
                    break
            if reset_depth > 0 or not re.search(r"\bif\b", rest):
                continue
        if re.match(r"if\s*\(\s*!\s*rst_ni\s*\)", stripped):
            if re.search(r"\bbegin\b", stripped):
                reset_depth = 1
            else:
                reset_single = True
            continue

        first_word = re.match(r"[A-Za-z_$]\w*", stripped)
        first_word = first_word.group() if first_word else ""
        excluded = (
            first_word in DECL_TYPES
            or first_word in ("function", "endfunction", "always_ff", "always_comb", "always", "for",
                              "endmodule", "return")
            or "/*" in stripped
            or re.search(r"\$(fatal|error|warning|info|display)\b", stripped)
            # generate blocks follow the parameters
            or re.search(r"\bbegin\s*:\s*\w+", stripped)
            # declarations of user types
            or (first_word not in KEYWORDS and re.fullmatch(
                r"[A-Za-z_]\w*(\s*::\s*\w+)?\s+(signed\s+)?(\[[^\]]*\]\s*)*[A-Za-z_]\w*"
                r"(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;", stripped))
            # instance headers
            or re.fullmatch(r"[A-Za-z_]\w*\s*#\s*\(|\)\s*[A-Za-z_]\w*\s*\(|[A-Za-z_]\w*\s+[A-Za-z_]\w*\s*\(",
                            stripped)
        )

        # Statement target, carried over continuation lines
        continuation = target_open or open_depth > 0
        try:
            line = Line(text, continuation)
        except ValueError:
            line = None
            excluded = True
        if not continuation:
            target = line.target() if line is not None else None
        line_target = target
        open_depth = max(0, open_depth + sum(stripped.count(c) for c in "([{")
                         - sum(stripped.count(c) for c in ")]}"))
        if continuation:
            target_open = ";" not in stripped and target_open
        else:
            target_open = line is not None and bool(line.assignments) and line.assignments[-1][2] is None
        if not target_open and open_depth == 0:
            target = None

        if excluded:
            continue
        found = mutations(line, widths, names)
        if not found:
            continue
        # An if is datapath when it compares datapath values for a datapath statement.
        # An if on an enable is control.
        if not line_target and "if" in line.idents():
            guarded = next((t for t in own_targets[number:number + 6] if t), "")
            is_datapath = bool(line.idents() & datapath) and (
                guarded in datapath or guarded.split(".")[0] in datapath)
        elif line_target:
            is_datapath = line_target in datapath or line_target.split(".")[0] in datapath
        else:
            is_datapath = bool(line.idents() & datapath)
        result.append((number, "datapath" if is_datapath else "control", line, found))
    return result


def digest(*parts):
    return int(hashlib.sha256(":".join(str(p) for p in parts).encode()).hexdigest(), 16)


def test_for(unit, text, block="rx"):
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    rules, fallback, _, _ = BLOCKS[block]
    for rule_unit, pattern, test in rules:
        if unit == rule_unit and re.search(pattern, text):
            return test
    return fallback


def top_seed(test, top_list, block="rx"):
    """Entry of a test in the top-level list as top:name:seed.

    The receive block takes the first full-size entry. The transmit and flow
    blocks take the first reduced one where the list has it, because it builds
    faster, and the first entry otherwise.
    """
    entries = []
    for text in Path(top_list).read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#") or fields[0] != test:
            continue
        entries.append((any(f == "cfg=reduced" for f in fields[2:]),
                        any(f.startswith("cfg=") for f in fields[2:]), fields[1]))
    if block == "rx":
        entries = [(False, False, seed) for _, sized, seed in entries if not sized]
    else:
        entries.sort(key=lambda entry: not entry[0])
    if entries:
        return f"{BLOCKS[block][3]}:{test}:{entries[0][2]}"
    sys.exit(f"{test} is not in {top_list}")


def cmd_lines(args):
    for path in args.files:
        unit = Path(path).stem
        for number, cls, line, found in candidates(path):
            if args.verbose:
                print(f"{unit}\t{number}\t{cls}\t{','.join(found)}\t{line.text.strip()}")
            else:
                print(f"{unit}\t{path}\t{number}\t{cls}")


def cmd_spread(args):
    """Take rows in the given (shuffled) order, one per unit per pass."""
    rows = [text.rstrip("\n") for text in sys.stdin if text.strip()]
    taken = []
    passes = {}
    for pass_index in range(1, len(rows) + 1):
        for row in rows:
            if len(taken) == args.count:
                break
            unit = row.split("\t")[0]
            if row in taken or passes.get(unit, 0) >= pass_index:
                continue
            passes[unit] = passes.get(unit, 0) + 1
            taken.append(row)
        if len(taken) == args.count:
            break
    if len(taken) < args.count:
        sys.exit(f"only {len(taken)} candidate lines for {args.count}")
    print("\n".join(taken))


def cmd_pick(args):
    """Table rows for drawn lines: id, unit, file, line, class, old, new, test."""
    names = read_operators()
    prefix = BLOCKS[args.block][2]
    next_id = args.first_id
    for text in sys.stdin:
        if not text.strip():
            continue
        unit, path, number, cls = text.rstrip("\n").split("\t")
        number = int(number)
        found = next(f for n, _, _, f in candidates(path) if n == number)
        old = Path(path).read_text().splitlines()[number - 1]
        order = sorted(names, key=lambda name: digest(args.seed, path, number, name))
        name = next(n for n in order if n in found)
        sites = found[name]
        new = sites[digest(args.seed, path, number, name, "site") % len(sites)]
        test = test_for(unit, old, args.block)
        if unit not in UNIT_TESTS:
            test = top_seed(test, args.top_list, args.block)
        if "\t" in old or "\t" in new:
            sys.exit(f"{path}:{number} holds a tab")
        print(f"{prefix}{next_id:02d}\t{unit}\t{path}\t{number}\t{cls}\t{old}\t{new}\t{test}")
        print(f"{prefix}{next_id:02d} {name}", file=sys.stderr)
        next_id += 1


def cmd_apply(args):
    """Replace one line of a copied file, checking the old text first."""
    path = Path(args.file)
    lines = path.read_text().split("\n")
    index = args.line - 1
    if index >= len(lines) or lines[index] != args.old:
        # Edits above the line move it, so take the nearest line with the same text
        matches = [i for i, text in enumerate(lines) if text == args.old]
        if not matches:
            print("line gone")
            sys.exit(3)
        index = min(matches, key=lambda i: abs(i - (args.line - 1)))
    lines[index] = args.new
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    lines = sub.add_parser("lines", help="candidate lines as unit, file, line, class")
    lines.add_argument("files", nargs="+")
    lines.add_argument("--verbose", action="store_true")
    lines.set_defaults(func=cmd_lines)
    spread = sub.add_parser("spread", help="take COUNT lines from stdin spread over the units")
    spread.add_argument("count", type=int)
    spread.set_defaults(func=cmd_spread)
    pick = sub.add_parser("pick", help="operator and test for each drawn line")
    pick.add_argument("--seed", required=True)
    pick.add_argument("--first-id", type=int, required=True)
    pick.add_argument("--top-list", required=True)
    pick.add_argument("--block", choices=sorted(BLOCKS), default="rx")
    pick.set_defaults(func=cmd_pick)
    apply = sub.add_parser("apply", help="apply one row to a copied file")
    apply.add_argument("file")
    apply.add_argument("line", type=int)
    apply.add_argument("old")
    apply.add_argument("new")
    apply.set_defaults(func=cmd_apply)
    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
