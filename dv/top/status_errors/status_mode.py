import importlib.util
import sys
from pathlib import Path

import descriptor
import mode as modes
import receiver
import scene
import toptest
from topcheck import Checker

SNR_DB = 15.0
PATHS = 4
LEAD_FB = 160
TAIL_FB = 300
# Fixed because the gain is written with the configuration, before any sample exists. At 15 dB
# per hydrophone it puts the median data LLR near 24 LSB.
LLR_GAIN = 13 / 256


def test_mode(ring_log2=14):
    """The e2e_sv mode with one block per packet, so that a status case costs little time."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=1,
                      pilot_dp=4, omp_o=2, modulation="qpsk", pre_len=128, post_len=128,
                      ring_log2=ring_log2)
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    mode.llr_gain = LLR_GAIN
    return mode


def frames_per_fb(mode):
    return 2 * mode.cic_ratio


def packet_start(mode, index, gaps):
    """Transmit time of a packet in fb samples, gaps[k] following packet k."""
    return LEAD_FB + index * mode.packet_fb + sum(gaps[:index])


def descriptor_ring(cfg, setup, count, posted):
    """Descriptors past the four of host_config in a ring of count, posted ones, then capture.
    The bench waits on DESC_HEAD, which wraps, so the ring is longer than the jobs of a test."""
    llr_size, cir_size, scratch_size = toptest.buffer_sizes(setup)
    for i in range(toptest.DESC_COUNT, count):
        addr = toptest.DESC_BASE + i * descriptor.DESC_BYTES
        raw = descriptor.pack_descriptor(
            llr_addr=toptest.LLR_BASE + i * toptest.SLOT_STRIDE, llr_size=llr_size,
            cir_addr=toptest.CIR_BASE + i * toptest.SLOT_STRIDE, cir_size=cir_size,
            scratch_addr=toptest.SCRATCH_BASE + i * toptest.SLOT_STRIDE, scratch_size=scratch_size)
        cfg.memory(addr, raw)
        cfg.descriptor_region(i, addr, descriptor.DESC_BYTES)
        cfg.output_region(i, toptest.LLR_BASE + i * toptest.SLOT_STRIDE, llr_size)
        cfg.output_region(i, toptest.CIR_BASE + i * toptest.SLOT_STRIDE, cir_size)
    cfg.write_reg("DescCount", Count=count)
    cfg.write_reg("DescTail", Index=posted)
    cfg.write_reg("Ctrl", CaptureEn=1, DetEn=1)


def load_reference_run():
    """The shared bench's reference run, kept in the worked example of the bench."""
    path = Path(__file__).resolve().parents[1] / "e2e_sv" / "check.py"
    sys.path.insert(0, str(path.parent))
    spec = importlib.util.spec_from_file_location("e2e_sv_check", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.reference_run


def start_check(out, packets):
    """The model's run of the scene, which must decode every packet cleanly, and a checker.

    Returns None after printing the reason when the model's run of the scene is not clean.
    """
    setting = scene.read(out / "scene.txt")
    mode = test_mode()
    setup, frames, clean_frames = load_reference_run()(out, mode, setting)
    statuses = [r.status for r in setup.results]
    if frames != clean_frames or statuses != ["ok"] * packets:
        print(f"FAIL scenario: model statuses {statuses}, {frames} and {clean_frames} frames")
        return None
    toptest.save_expected(setup, out, {"expected_jobs": packets})
    return Checker(out), toptest.load_regs(), mode


def read_log(path):
    """Lines of key and values, as the bench writes irq.txt."""
    values = {}
    for line in path.read_text().splitlines():
        key, *rest = line.split()
        values[key] = rest
    return values


def irq_bit(regs, name):
    return 1 << regs.field("IrqStatus", name)[0]


def check_interrupts(checker, regs, log, wanted, unwanted):
    causes = int(log["irq_causes"][0], 16)
    checker.rows.append(("interrupts", "causes", f"{causes:08x}", f"wanted {', '.join(wanted)}"))
    for name in wanted:
        if not causes & irq_bit(regs, name):
            checker.fail(f"interrupt cause {name} never seen, causes {causes:08x}", f"irq.{name}")
    for name in unwanted:
        if causes & irq_bit(regs, name):
            checker.fail(f"interrupt cause {name} seen, nothing in the scene raises it",
                         f"irq.{name}")
