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

        # The write must end while the frame before the staged one is still on air
        if rekey_psdu >= len(run.psdus):
            report.error(f"PSDU {rekey_psdu} never went on air")
            return
        on_air = run.psdus[rekey_psdu]
        carried = [run.frame_of(m) for m in run.on_air if m.psdu == rekey_psdu]
        if not carried or carried[0] is None or carried[0].index != staged - 1:
            report.error(f"PSDU {rekey_psdu} does not carry frame {staged - 1}, so the key write "
                         f"did not meet frame {staged} staged behind it")
        if rekey >= on_air.end_cycle:
            report.error(f"key write ended at cycle {rekey}, after PSDU {rekey_psdu} ended at "
                         f"{on_air.end_cycle}, so the run does not reach its case")
        report.note(f"key write ended {on_air.end_cycle - rekey} cycles before PSDU "
                    f"{rekey_psdu} ended")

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
