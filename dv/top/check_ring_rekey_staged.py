#!/usr/bin/env python3
"""Check a protected AC_VO burst whose pairwise slot is written while a frame
is on air and the next is staged. The staged frame is planned again and sent
whole under the new key, no frame goes out as zero-length delimiters or is
charged an attempt, and every frame is sent once."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402


def main(out_dir):
    name = "ring_rekey_staged"

    def extra(run, sends, writes):
        report = run.report
        words = run.words
        staged = int(ta.info_value(words, "staged_frame"))
        rekey_psdu = int(ta.info_value(words, "rekey_psdu"))
        rekey = int(ta.info_value(words, "rekey"))
        cnt_retry = int(ta.info_value(words, "cnt_retry"))

        # The write must end after the frame ahead of the staged one and before the next request
        if rekey_psdu + 1 >= len(run.psdus):
            report.error(f"PSDU {rekey_psdu + 1} never went on air")
            return
        carried = [i for i, ss in sends.items() for s in ss if s.psdu.index == rekey_psdu]
        if carried != [staged - 1]:
            report.error(f"PSDU {rekey_psdu} carries frames {carried}, not frame {staged - 1}, so "
                         f"the key write did not meet frame {staged} staged behind it")
        ended = run.psdus[rekey_psdu].end_cycle
        after = run.psdus[rekey_psdu + 1].request_cycle
        if rekey >= after:
            report.error(f"key write ended at cycle {rekey}, after PSDU {rekey_psdu + 1} was "
                         f"requested at {after}, so the run does not reach its case")
        report.note(f"key write ended {rekey - ended} cycles after PSDU {rekey_psdu} ended and "
                    f"{after - rekey} cycles before PSDU {rekey_psdu + 1} was requested")

        # Every frame whole exactly once, and no zero-length delimiters
        for f in run.frames:
            count = len(sends.get(f.index, []))
            if count != 1:
                report.error(f"frame {f.index} went on air whole {count} times, model once")
        late = ta.late_psdus(run.out_dir, report)
        if late:
            report.error(f"PSDUs {late} carry zero-length delimiters in place of a frame")
        whole = {m.psdu for m in run.on_air}
        for p in run.psdus:
            if p.index not in whole:
                report.error(f"PSDU {p.index} carries no whole frame")

        # The staged frame under the new key, and nothing charged
        ss = sends.get(staged, [])
        if ss and ss[0].opened.write is not writes[-1]:
            report.error(f"frame {staged} sent under the key written at cycle "
                         f"{ss[0].opened.write.cycle}, model the key written at "
                         f"{writes[-1].cycle}")
        if cnt_retry != 0:
            report.error(f"CNT_RETRY {cnt_retry}, model 0: an attempt was charged")

    return rm.check_protected_ring(out_dir, name, packing=False, extra=extra)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
