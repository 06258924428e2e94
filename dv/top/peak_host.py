"""Checks of the peak-rate runs with a fixed host latency and symbol-burst pulls"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import trafficcheck as tc  # noqa: E402

# Peak PHY rate of each build, Mb/s, from the interface specification
PEAK_MBPS = {True: 866.7, False: 3466.7}


def check(out_dir, name):
    report = ta.Report(name)
    try:
        words = ta.info_words(out_dir)
        underruns = int(ta.info_value(words, "underruns"))
        max_reads = int(ta.info_value(words, "max_reads"))
        msdu_len = int(ta.info_value(words, "msdu_len"))
        queued = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Zero-length delimiters in place of late MPDUs, PSDU by PSDU
    zero_length = 0
    data_psdus = [p for p in psdus if p.rate.fmt == at.FMT_VHT]
    for psdu in data_psdus:
        items, _ = tc.walk_vht(psdu, report)
        runs = [item for item in items if item[0] == "late"]
        if runs:
            count = sum(run[2] for run in runs)
            zero_length += count
            report.error(f"PSDU {psdu.index}: {count} zero-length delimiters in {len(runs)} runs "
                         f"for late MPDUs")
    if underruns:
        report.error(f"{underruns} underruns")

    # Every MSDU acknowledged once, its retries its transmissions less one
    bodies = {m["body"]: cookie for cookie, m in queued.items()}
    sends = {}
    for f in frames:
        if f.hdr.fc0 == fr.FC_QOS_DATA:
            cookie = bodies.get(f.body)
            if cookie is None:
                report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} carries no queued MSDU")
                continue
            sends[cookie] = sends.get(cookie, 0) + 1
    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for cookie, m in queued.items():
        entries = seen.get(cookie, [])
        if len(entries) != 1:
            report.error(f"MSDU {m['index']}: {len(entries)} completions")
            continue
        c = entries[0]
        want = (ta.TXS_OK, max(sends.get(cookie, 0) - 1, 0))
        if (c["status"], c["retries"]) != want:
            report.error(f"MSDU {m['index']}: status {c['status']} retries {c['retries']}, model "
                         f"status {want[0]} retries {want[1]}")

    # Goodput from the first data preamble to the end of the last data PPDU
    if data_psdus:
        small = data_psdus[0].rate.nss == 2
        start = min(p.preamble_cycle for p in data_psdus)
        end = max(p.end_cycle for p in data_psdus)
        delivered = sum(1 for c in cpls if c["status"] == ta.TXS_OK) * msdu_len
        goodput = delivered * 8 * at.CYC_PER_US / (end - start)
        report.note(f"goodput {goodput:.1f} Mb/s of MSDU octets over {len(data_psdus)} data PPDUs "
                    f"and {(end - start) / at.CYC_PER_US:.1f} us, peak PHY rate "
                    f"{PEAK_MBPS[small]} Mb/s")
    else:
        report.error("no data PPDU was sent")
    report.note(f"{zero_length} zero-length delimiters, {underruns} underruns, at most "
                f"{max_reads} host reads outstanding")
    return report.finish()
