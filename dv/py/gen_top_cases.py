#!/usr/bin/env python3
"""Write the Ladoga-MIMO top-level test cases and their index"""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ldg_stim import (  # noqa: E402
    AW_AFTER_WLAST,
    AW_AFTER_WVALID,
    AXIS_BITS,
    MAX_ANT,
    MAX_LAYERS,
    MODE_BOX,
    MODE_DOWNLINK,
    MODE_MMSE,
    Beat,
    Case,
    Epoch,
    Job,
    axi_subordinate_knobs,
    canonical_bit_order,
    channel_exponent,
    fill_downlink_data,
    fill_rayleigh,
    fill_uplink_data,
    mmse_gain,
    rayleigh,
    rng_of,
    seed_of,
    set_channel,
    squares_decomposition,
)

# Cases small enough to keep in the repository
COMMITTED = {
    "up_recip_corners",
    "box_recip_corners",
    "up_full_scale_los",
    "desc_n0_zero",
    "tag_stray_beat",
    "framing_early",
    "framing_late",
    "tag_next_job_mid_rx",
    "tag_next_job_rx_boundary",
    "tag_next_job_last_re",
    "tag_next_job_last_re_whole",
    "tag_next_job_last_column",
    "tag_next_job_mid_sym",
    "tag_next_job_mid_chan",
    "tag_next_job_late_mid_rx",
    "tag_next_job_late_last_re",
    "tag_next_job_late_last_column",
    "tag_next_job_late_last_sym",
    "tag_other_mid_rx",
    "tag_other_rx_boundary",
    "tag_other_last_re",
    "tag_other_late_last_re",
    "tag_cancelled_mid_rx",
    "tag_other_mid_chan",
    "tag_other_last_column",
    "tag_other_mid_sym",
    "tag_other_last_sym",
    "tag_held_abort_rx",
    "tag_held_abort_before_rx",
    "tag_held_abort_mid_rx",
    "tag_held_abort_chan",
    "tag_held_abort_sym",
    "down_saturation",
    "abort_early_tlast_rx",
    "abort_early_tlast_edge_rx",
    "abort_early_tlast_chan",
    "abort_early_tlast_edge_chan",
    "abort_early_tlast_sym",
    "abort_early_tlast_edge_sym",
    "abort_late_tlast_rx",
    "abort_late_tlast_chan",
    "abort_late_tlast_sym",
    "abort_cut_rx",
    "abort_cut_chan",
    "abort_cut_sym",
    "abort_stray_rx",
    "tag_leftover_abort",
    "tag_leftover_abort_ring4",
    "tag_leftover_abort_up",
    "tag_leftover_reject",
    "tag_leftover_timeout",
    "tag_leftover_timeout_up",
}

STREAM_INDEX = {"rx": 0, "chan": 1, "sym": 2}

DEFAULT_KNOBS = {"rx_gap": 10, "chan_gap": 10, "sym_gap": 10, "llr_bp": 10, "pre_bp": 10, "axi_latency": 4}

CASES = {}


def case(group="ci"):
    def register(function):
        CASES[function.__name__] = (group, function)
        return function

    return register


def new_case(name, group, **knobs):
    merged = dict(DEFAULT_KNOBS)
    merged["seed"] = seed_of(name) & 0x7FFFFFFF
    merged.update(knobs)
    return Case(name=name, group=group, knobs=merged)


def uplink(rng, index, snr_db=8.0, layer_gain=None, **fields):
    job = Job(index=index, noise=10 ** (-snr_db / 10), **fields)
    fill_rayleigh(job, rng, layer_gain)
    fill_uplink_data(job, rng)
    return job


def downlink(rng, index, beta=0.05, **fields):
    fields.setdefault("first_bundle", 144)
    job = Job(index=index, mode=MODE_DOWNLINK, noise=beta, **fields)
    fill_rayleigh(job, rng)
    fill_downlink_data(job, rng)
    return job


def one_job_case(name, group, job_fields, knobs=None, maker=uplink):
    result = new_case(name, group, **(knobs or {}))
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(maker(rng, 0, **job_fields), rng)
    result.epochs.append(epoch)
    return result


# Uplink MMSE, directed


@case()
def up_layers_1(name):
    return one_job_case(name, "ci", dict(layers=1, iterations=3, bundle_size=4, bundle_count=3, symbols=2))


@case()
def up_layers_16(name):
    modulation = [0, 1, 2, 3] * 4
    return one_job_case(name, "ci", dict(layers=16, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                         modulation=modulation, snr_db=10.0))


@case()
def up_ant_16(name):
    return one_job_case(name, "ci", dict(layers=4, iterations=2, antennas=16, bundle_size=3, bundle_count=2, symbols=2))


@case()
def up_ant_32(name):
    return one_job_case(name, "ci", dict(layers=4, iterations=2, antennas=32, bundle_size=3, bundle_count=2, symbols=2))


@case()
def up_ant_64(name):
    return one_job_case(name, "ci", dict(layers=4, iterations=2, antennas=64, bundle_size=3, bundle_count=2, symbols=2))


def modulation_case(name, modulation, snr_db):
    return one_job_case(name, "ci", dict(layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=2,
                                         modulation=[modulation] * 16, snr_db=snr_db))


@case()
def up_mod_qpsk(name):
    return modulation_case(name, 0, -3.0)


@case()
def up_mod_16qam(name):
    return modulation_case(name, 1, 2.0)


@case()
def up_mod_64qam(name):
    return modulation_case(name, 2, 8.0)


@case()
def up_mod_256qam(name):
    return modulation_case(name, 3, 14.0)


@case()
def up_iter_1(name):
    return one_job_case(name, "ci", dict(layers=6, iterations=1, bundle_size=3, bundle_count=2, symbols=2))


@case()
def up_iter_8(name):
    return one_job_case(name, "ci", dict(layers=6, iterations=8, bundle_size=3, bundle_count=2, symbols=2))


@case()
def up_bundle_1(name):
    return one_job_case(name, "ci", dict(layers=4, iterations=2, bundle_size=1, bundle_count=10, symbols=2))


@case()
def up_bundle_12(name):
    return one_job_case(name, "ci", dict(layers=4, iterations=2, bundle_size=12, bundle_count=2, symbols=2))


@case()
def up_back_to_back(name):
    result = new_case(name, "ci", rx_gap=0, chan_gap=0, llr_bp=0)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=4, iterations=2, bundle_size=4, bundle_count=3, symbols=2, first_bundle=0), rng)
    epoch.add(uplink(rng, 1, layers=8, iterations=3, antennas=32, bundle_size=2, bundle_count=3, symbols=2,
                     first_bundle=3, modulation=[2] * 16, snr_db=22.0), rng)
    epoch.add(uplink(rng, 2, layers=2, iterations=1, antennas=16, bundle_size=5, bundle_count=2, symbols=3,
                     first_bundle=6, modulation=[0] * 16), rng)
    epoch.add(uplink(rng, 3, layers=12, iterations=2, bundle_size=1, bundle_count=4, symbols=2, first_bundle=8,
                     snr_db=20.0), rng)
    result.epochs.append(epoch)
    return result


@case()
def up_two_slots(name):
    """The second job's channel fills the same buffer bundles behind the first job's readers"""
    result = new_case(name, "ci", rx_gap=0, chan_gap=0)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=8, iterations=3, bundle_size=3, bundle_count=4, symbols=4, first_bundle=10), rng)
    epoch.add(uplink(rng, 1, layers=8, iterations=2, bundle_size=3, bundle_count=4, symbols=3, first_bundle=10), rng)
    result.epochs.append(epoch)
    return result


def corner_columns(rng, job, targets, regularizer):
    """Columns whose tree result T plus the regularizer hits each target X"""
    columns = np.zeros((job.antennas, job.layers), dtype=complex)
    anchor = int(np.argmax(targets[: job.layers]))
    for u, target in enumerate(targets[: job.layers]):
        tree = target - regularizer
        start = 0
        if u == anchor:
            columns[0, u] = 4096  # sets n = 0 for the bundle
            tree -= 4096 * 4096 // 64
            start = 1
        parts = squares_decomposition(tree, count=job.antennas - start)
        assert parts is not None, (target, tree)
        for a, m in enumerate(parts):
            sign = 1 if rng.integers(0, 2) else -1
            if rng.integers(0, 2):
                columns[start + a, u] = 8 * m * sign
            else:
                columns[start + a, u] = 1j * 8 * m * sign
    return columns


def gain_targets(regularizer):
    """Tree results giving p_u at exact powers of two and at the clamp"""
    found = []
    for wanted in (16384, 8192, 4096, 2048):
        low, high = 1, 1 << 30
        while low < high:
            middle = (low + high) // 2
            if mmse_gain(middle, regularizer) < wanted:
                low = middle + 1
            else:
                high = middle
        if mmse_gain(low, regularizer) == wanted:
            found.append(low + regularizer)
    return found


def corner_case(name, group, mode):
    result = new_case(name, group)
    rng = rng_of(name)
    epoch = Epoch()
    regularizer = 1000
    targets = [
        [1 << 18, (1 << 19) - 1, 1 << 20, (1 << 21) - 1, 1 << 15, (1 << 16) - 1, 1 << 22, (1 << 23) - 1],
        [1 << 24, (1 << 25) - 1, 1 << 17, (1 << 18) - 1, 1 << 12, (1 << 13) - 1, 1 << 21, 3 << 19],
        (gain_targets(regularizer) + [1 << 19, (1 << 20) - 1, 1 << 16, (1 << 17) - 1, 1 << 14] * 2)[:8],
    ]
    first = Job(index=0, mode=mode, layers=8, iterations=3, bundle_size=2, bundle_count=3, symbols=2,
                reg=(regularizer, -16), inv_reg=(32768, -5), modulation=[1, 2] * 8)
    for bundle, bundle_targets in enumerate(targets):
        columns = corner_columns(rng, first, bundle_targets, regularizer if mode == MODE_MMSE else 0)
        set_channel(first, rng, bundle, None, exponent=0, mantissas=columns)
    fill_uplink_data(first, rng, fixed_exponent=0, e_ref=0)
    epoch.add(first, rng)

    # Inputs below 2^(b-4), where d_u takes its largest mantissa
    second = Job(index=1, mode=mode, layers=4, iterations=2, bundle_size=2, bundle_count=1, symbols=2,
                 first_bundle=3, reg=(32768, -40), inv_reg=(32768, -10), modulation=[0] * 16)
    columns = np.zeros((second.antennas, second.layers), dtype=complex)
    columns[0, 0] = 4096
    columns[1, 1] = 8
    columns[2, 2] = 8 + 8j
    columns[3:6, 3] = 8
    set_channel(second, rng, 0, None, exponent=0, mantissas=columns)
    fill_uplink_data(second, rng, fixed_exponent=0, e_ref=0)
    epoch.add(second, rng)
    result.epochs.append(epoch)
    return result


@case()
def up_recip_corners(name):
    return corner_case(name, "ci", MODE_MMSE)


@case()
def box_recip_corners(name):
    return corner_case(name, "ci", MODE_BOX)


def shaped_case(name, group, shape, mode=MODE_MMSE, snr_db=15.0, layers=8):
    result = new_case(name, group)
    rng = rng_of(name)
    epoch = Epoch()
    job = Job(index=0, mode=mode, layers=layers, iterations=3, bundle_size=3, bundle_count=3, symbols=2,
              noise=10 ** (-snr_db / 10))
    for bundle in range(job.bundle_count):
        h = rayleigh(rng, job.antennas, job.layers)
        if shape == "full_scale":
            largest = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
            mantissas = np.round(h.real / largest * 32767) + 1j * np.round(h.imag / largest * 32767)
            mantissas[int(rng.integers(0, job.antennas)), int(rng.integers(0, job.layers))] = -32768 - 32768j
            set_channel(job, rng, bundle, None, exponent=-3 + bundle, mantissas=mantissas)
        elif shape == "los":
            angle = rng.uniform(-1, 1)
            phase = math.pi * np.arange(job.antennas) * angle
            los = np.where(np.cos(phase) >= 0, 32767, -32768) + 1j * np.where(np.sin(phase) >= 0, 32767, -32768)
            mantissas = np.round(h * 4000)
            mantissas[:, 0] = los
            set_channel(job, rng, bundle, None, exponent=-2, mantissas=mantissas)
        elif shape == "weak":
            h[:, 1] *= 0.1
            set_channel(job, rng, bundle, h)
        elif shape == "zero":
            h[:, 2] = 0
            set_channel(job, rng, bundle, h)
    fill_uplink_data(job, rng)
    epoch.add(job, rng)
    result.epochs.append(epoch)
    return result


@case()
def up_full_scale(name):
    return shaped_case(name, "ci", "full_scale")


@case()
def up_full_scale_los(name):
    return shaped_case(name, "ci", "los")


@case()
def up_weak_column(name):
    return shaped_case(name, "ci", "weak")


@case()
def up_zero_column(name):
    return shaped_case(name, "ci", "zero")


@case()
def box_zero_column(name):
    return shaped_case(name, "ci", "zero", mode=MODE_BOX)


def strong_layer_case(name, noise):
    gains = [1.0] * 16
    gains[0] = math.sqrt(10)
    return one_job_case(name, "ci", dict(layers=8, iterations=3, bundle_size=3, bundle_count=2, symbols=2,
                                         snr_db=-10 * math.log10(noise), layer_gain=gains))


@case()
def up_strong_layer_n0_0p25(name):
    return strong_layer_case(name, 0.25)


@case()
def up_strong_layer_n0_0p01(name):
    return strong_layer_case(name, 0.01)


@case()
def up_exponent_change(name):
    """Full-scale received vectors whose block exponent changes every symbol"""
    result = new_case(name, "ci")
    rng = rng_of(name)
    epoch = Epoch()
    job = Job(index=0, layers=8, iterations=2, bundle_size=2, bundle_count=2, symbols=4, noise=0.05)
    fill_rayleigh(job, rng)
    fill_uplink_data(job, rng, exponent_pattern=[0, 2, -1, 1], e_ref=0)
    epoch.add(job, rng)
    result.epochs.append(epoch)
    return result


@case()
def up_symbols_out_8(name):
    return one_job_case(name, "ci", dict(layers=8, iterations=3, bundle_size=3, bundle_count=2, symbols=2,
                                         out_symbols=1, modulation=[0, 1, 2, 3] * 4, snr_db=20.0))


@case()
def up_symbols_out_12(name):
    return one_job_case(name, "ci", dict(layers=12, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                         out_symbols=1, snr_db=20.0))


@case()
def up_bit_order(name):
    result = one_job_case(name, "ci", dict(layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2,
                                           modulation=[0, 1, 2, 3] * 4, snr_db=25.0))
    rng = rng_of(name + "_table")
    table = canonical_bit_order()
    for modulation in range(4):
        m = modulation + 1
        order = list(rng.permutation(2 * m))
        table[modulation] = [(int(rng.integers(0, 2)), int(rng.integers(0, 8)) if o == 1 else order[o % (2 * m)] % m,
                              int(rng.integers(0, 2))) for o in range(8)]
    result.bit_order = table
    return result


@case()
def up_llr_scale(name):
    scales = [1, 8, 32, 64, 128, 200, 255, 0] * 2
    return one_job_case(name, "ci", dict(layers=8, iterations=3, bundle_size=3, bundle_count=2, symbols=2,
                                         llr_scale=scales, modulation=[1, 2] * 8, snr_db=25.0))


def random_uplink_job(rng, index, first_bundle, box=False):
    layers = int(rng.integers(1, 17))
    fields = dict(
        mode=MODE_BOX if box and rng.integers(0, 2) else MODE_MMSE,
        layers=layers,
        iterations=int(rng.integers(1, 9)),
        antennas=int(rng.choice([16, 32, 64])),
        bundle_size=int(rng.integers(1, 13)),
        bundle_count=int(rng.integers(1, 4)),
        symbols=int(rng.integers(1, 4)),
        first_bundle=first_bundle,
        modulation=[int(m) for m in rng.integers(0, 4, 16)],
        llr_scale=[int(s) for s in rng.integers(8, 64, 16)],
        out_symbols=int(rng.integers(0, 4) == 0),
    )
    return uplink(rng, index, snr_db=float(rng.uniform(5, 30)), **fields)


def random_case(name, group, jobs, box=False, with_downlink=False, **knobs):
    result = new_case(name, group, **knobs)
    rng = rng_of(name)
    epoch = Epoch()
    up_bundle, down_bundle = 0, 144
    for index in range(jobs):
        if with_downlink and rng.integers(0, 3) == 0:
            fields = dict(layers=int(rng.integers(1, 17)), iterations=int(rng.integers(1, 9)),
                          antennas=int(rng.choice([16, 32, 64])), bundle_size=int(rng.integers(1, 13)),
                          bundle_count=int(rng.integers(1, 4)), symbols=int(rng.integers(1, 4)),
                          first_bundle=down_bundle, amp_target=int(rng.integers(256, 4096)))
            job = downlink(rng, index, beta=float(rng.uniform(0.01, 0.3)), **fields)
            down_bundle = 144 + (down_bundle - 144 + job.bundle_count) % 100
        else:
            job = random_uplink_job(rng, index, up_bundle, box)
            up_bundle = (up_bundle + job.bundle_count) % 100
        epoch.add(job, rng)
    result.epochs.append(epoch)
    return result


@case()
def up_random_mixed_a(name):
    return random_case(name, "ci", 5, rx_gap=30, chan_gap=30, llr_bp=40, axi_latency=12)


@case()
def up_random_mixed_b(name):
    return random_case(name, "ci", 5, rx_gap=50, chan_gap=20, llr_bp=70, axi_latency=20)


@case()
def up_random_mixed_c(name):
    return random_case(name, "ci", 6, rx_gap=5, chan_gap=60, llr_bp=20, axi_latency=2)


@case()
def up_desc_ring_wrap(name):
    result = new_case(name, "ci", desc_size=3, cpl_size=4)
    rng = rng_of(name)
    epoch = Epoch()
    for index in range(7):
        epoch.add(uplink(rng, index % 3, layers=2 + index, iterations=2, bundle_size=2, bundle_count=1, symbols=1,
                         first_bundle=index), rng)
    result.epochs.append(epoch)
    return result


@case()
def up_cpl_ring_full(name):
    """Software holds the completion consumer index, so the ring fills and records wait"""
    result = new_case(name, "ci", cpl_size=2, cpl_hold=400)
    rng = rng_of(name)
    epoch = Epoch()
    for index in range(4):
        epoch.add(uplink(rng, index, layers=4, iterations=1, bundle_size=2, bundle_count=1, symbols=1,
                         first_bundle=index), rng)
    result.epochs.append(epoch)
    return result


@case()
def up_split(name):
    """SPLIT moved up, with an uplink job above the reset split"""
    return one_job_case(name, "ci", dict(layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=2,
                                         first_bundle=197), knobs=dict(split=200))


@case()
def up_deep(name):
    """Sixteen layers and eight iterations, the longest context lifetime"""
    return one_job_case(name, "ci", dict(layers=16, iterations=8, bundle_size=12, bundle_count=2, symbols=2,
                                         snr_db=12.0))


@case()
def up_bit_order_late(name):
    """A new bit-order table written between two jobs applies only to the second"""
    result = new_case(name, "ci", bit_order_from=1)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=4, iterations=2, bundle_size=3, bundle_count=1, symbols=2,
                     modulation=[0, 1, 2, 3] * 4), rng)
    epoch.add(uplink(rng, 1, layers=4, iterations=2, bundle_size=3, bundle_count=1, symbols=2, first_bundle=1,
                     modulation=[3, 2, 1, 0] * 4), rng)
    result.epochs.append(epoch)
    table = canonical_bit_order()
    for modulation in range(4):
        m = modulation + 1
        table[modulation] = [((o + 1) % 2, (o // 2) % m, int(o % 3 == 0)) for o in range(8)]
    result.bit_order = table
    return result


@case()
def up_irq_polled(name):
    """Interrupts masked, software polls IRQ_STATUS"""
    return one_job_case(name, "ci", dict(layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
                        knobs=dict(irq_poll=1))


@case()
def down_full_scale(name):
    result = new_case(name, "ci")
    rng = rng_of(name)
    epoch = Epoch()
    job = Job(index=0, mode=MODE_DOWNLINK, layers=6, iterations=3, bundle_size=2, bundle_count=2, symbols=2,
              first_bundle=150, noise=0.02, amp_target=60 * 256)
    for bundle in range(job.bundle_count):
        h = rayleigh(rng, job.antennas, job.layers)
        largest = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
        mantissas = np.round(h.real / largest * 32767) + 1j * np.round(h.imag / largest * 32767)
        if bundle == 1:
            mantissas[:, 2] = 0
        set_channel(job, rng, bundle, None, exponent=-2, mantissas=mantissas)
    fill_downlink_data(job, rng)
    epoch.add(job, rng)
    result.epochs.append(epoch)
    return result


def aligned_symbols(column, quarters):
    """Full-scale symbols along conj(h_u) on antenna 0, all turned by the same quarter turns"""
    words = []
    for head in column:
        value = complex(1 if head.real >= 0 else -1, 1 if head.imag < 0 else -1) * 1j**quarters
        words.append((32767 if value.real > 0 else -32768) + 1j * (32767 if value.imag > 0 else -32768))
    return words


@case()
def down_saturation(name):
    """A channel close to rank one: every column full scale on antenna 0 and weak elsewhere, and
    each layer's symbol along conj(h_u) on antenna 0, so the layers add up on antenna 0 until t
    saturates. The amplitude target also saturates the output there."""
    result = new_case(name, "ci", min_saturated_res=10, min_output_saturations=1)
    rng = rng_of(name)
    epoch = Epoch()
    job = Job(index=0, mode=MODE_DOWNLINK, layers=16, iterations=3, bundle_size=3, bundle_count=2, symbols=2,
              first_bundle=160, noise=0.05, amp_target=48 * 256)
    heads = []
    for bundle in range(job.bundle_count):
        mantissas = np.clip(np.round(rng.standard_normal((job.antennas, job.layers)) * 2048), -32767, 32767)
        mantissas = mantissas + 1j * np.clip(np.round(rng.standard_normal((job.antennas, job.layers)) * 2048),
                                             -32767, 32767)
        mantissas[0] = rng.choice([-32767, 32767], job.layers) + 1j * rng.choice([-32767, 32767], job.layers)
        heads.append(mantissas[0])
        set_channel(job, rng, bundle, None, exponent=-2, mantissas=mantissas)
    job.sym = []
    for symbol in range(job.symbols):
        rows = []
        for subcarrier in range(job.subcarriers):
            words = rng.integers(-32768, 32768, MAX_LAYERS) + 1j * rng.integers(-32768, 32768, MAX_LAYERS)
            words[: job.layers] = aligned_symbols(heads[subcarrier // job.bundle_size], int(rng.integers(0, 4)))
            rows.append(words)
        job.sym.append(rows)
    epoch.add(job, rng)
    result.epochs.append(epoch)
    return result


@case()
def box_strong_layer(name):
    gains = [1.0] * 16
    gains[3] = math.sqrt(10)
    return one_job_case(name, "ci", dict(mode=MODE_BOX, layers=8, iterations=4, bundle_size=3, bundle_count=2,
                                         symbols=2, snr_db=10.0, layer_gain=gains, modulation=[1, 2] * 8))


@case()
def box_full_scale_los(name):
    return shaped_case(name, "ci", "los", mode=MODE_BOX)


# Reset


@case()
def reset_mid_traffic(name):
    result = new_case(name, "ci", first_cycle=1)
    rng = rng_of(name)
    before = Epoch()
    before.add(uplink(rng, 0, layers=8, iterations=3, bundle_size=4, bundle_count=3, symbols=4), rng)
    before.add(uplink(rng, 1, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2, first_bundle=3), rng)
    after = Epoch(kind="reset", trigger=20)
    after.add(uplink(rng, 0, layers=6, iterations=2, bundle_size=3, bundle_count=2, symbols=2), rng)
    result.epochs += [before, after]
    return result


@case()
def first_cycle_after_reset(name):
    return one_job_case(name, "ci", dict(layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
                        knobs=dict(first_cycle=1, rx_gap=0, chan_gap=0))


# Box, downlink, errors and abort


@case()
def box_basic(name):
    return one_job_case(name, "ci", dict(mode=MODE_BOX, layers=8, iterations=3, bundle_size=3, bundle_count=2,
                                            symbols=2, modulation=[0, 1, 2, 3] * 4, snr_db=20.0))


@case()
def box_layers_16(name):
    return one_job_case(name, "ci", dict(mode=MODE_BOX, layers=16, iterations=2, bundle_size=2, bundle_count=2,
                                            symbols=2, snr_db=20.0))


@case()
def box_symbols_out(name):
    return one_job_case(name, "ci", dict(mode=MODE_BOX, layers=4, iterations=4, antennas=32, bundle_size=2,
                                            bundle_count=2, symbols=2, out_symbols=1, snr_db=18.0))


@case()
def down_basic(name):
    return one_job_case(name, "ci", dict(layers=8, iterations=3, bundle_size=3, bundle_count=2, symbols=2),
                        maker=downlink)


@case()
def down_layers_16(name):
    return one_job_case(name, "ci", dict(layers=16, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
                        maker=downlink)


@case()
def down_layers_1_ant_16(name):
    return one_job_case(name, "ci", dict(layers=1, iterations=1, antennas=16, bundle_size=4, bundle_count=2,
                                            symbols=2, amp_target=40000), maker=downlink)


@case()
def down_weak_layer(name):
    """A layer 30 dB weaker, which only the symbol scale keeps in range"""
    result = new_case(name, "ci")
    rng = rng_of(name)
    epoch = Epoch()
    job = Job(index=0, mode=MODE_DOWNLINK, layers=4, iterations=3, bundle_size=2, bundle_count=2, symbols=2,
              first_bundle=144, noise=0.01)
    gains = [1.0, 1.0, 10 ** (-30 / 20), 1.0]
    fill_rayleigh(job, rng, gains)
    fill_downlink_data(job, rng)
    epoch.add(job, rng)
    result.epochs.append(epoch)
    return result


@case()
def mixed_up_down(name):
    result = new_case(name, "ci", rx_gap=0, chan_gap=0, sym_gap=0)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=8, iterations=3, bundle_size=3, bundle_count=2, symbols=2), rng)
    epoch.add(downlink(rng, 1, layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=2), rng)
    epoch.add(uplink(rng, 2, mode=MODE_BOX, layers=3, iterations=4, bundle_size=4, bundle_count=1, symbols=2,
                     first_bundle=2), rng)
    epoch.add(downlink(rng, 3, layers=12, iterations=1, antennas=32, bundle_size=1, bundle_count=4, symbols=2,
                       first_bundle=147), rng)
    result.epochs.append(epoch)
    return result


@case()
def random_all_modes(name):
    return random_case(name, "ci", 8, box=True, with_downlink=True, rx_gap=30, chan_gap=30, sym_gap=30,
                       llr_bp=40, pre_bp=40, axi_latency=10)


@case()
def desc_n0_zero(name):
    """MMSE descriptor with N0 = 0, its beats still sent, then a good job"""
    result = new_case(name, "ci", stream_delay=300)
    rng = rng_of(name)
    epoch = Epoch()
    bad = uplink(rng, 0, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1, reg=(0, 0))
    epoch.add(bad, rng)
    epoch.add(uplink(rng, 1, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2), rng)
    result.epochs.append(epoch)
    return result


@case()
def desc_malformed_each(name):
    """One malformed descriptor per check, each followed by a good job"""
    result = new_case(name, "ci", rx_gap=0, chan_gap=0, stream_delay=300, desc_size=32)
    rng = rng_of(name)
    epoch = Epoch()
    broken = [
        dict(raw_mode=3),
        dict(raw_layers=0),
        dict(raw_layers=17),
        dict(raw_iterations=0),
        dict(raw_iterations=9),
        dict(raw_antennas=48),
        dict(raw_bundle_size=13),
        dict(raw_symbols=0),
        dict(raw_symbols=17),
        dict(first_bundle=140),  # runs past SPLIT
        dict(reg=(0, 3)),
        dict(out_symbols=1, mode=MODE_DOWNLINK, first_bundle=144),
    ]
    index = 0
    for fields in broken:
        params = dict(layers=2, iterations=1, bundle_size=2, bundle_count=5, symbols=1)
        params.update(fields)
        if params.get("mode") == MODE_DOWNLINK:
            params.pop("mode")
            bad = downlink(rng, index, **params)
        else:
            bad = uplink(rng, index, **params)
        epoch.add(bad, rng, send=index % 2 == 0)
        index += 1
        epoch.add(uplink(rng, index, layers=2, iterations=1, bundle_size=1, bundle_count=1, symbols=1,
                         first_bundle=index), rng)
        index += 1
    result.epochs.append(epoch)
    return result


@case()
def axi_read_error(name):
    result = new_case(name, "ci", read_error_index=1, stream_delay=300)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1), rng)
    epoch.add(uplink(rng, 1, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1, first_bundle=1), rng)
    epoch.add(uplink(rng, 2, layers=3, iterations=2, bundle_size=2, bundle_count=1, symbols=2, first_bundle=2), rng)
    result.epochs.append(epoch)
    return result


def rejected_between_case(name, bad_fields, **knobs):
    """A good job, a rejected descriptor with its beats sent, and a good job fetched after RESTART.
    The testbench reads IRQ_STATUS again after its W1C write while the ring is halted."""
    result = new_case(name, "ci", irq_recheck=1, **knobs)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2), rng)
    epoch.add(uplink(rng, 1, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1, first_bundle=2,
                     **bad_fields), rng)
    epoch.add(uplink(rng, 2, layers=3, iterations=2, bundle_size=3, bundle_count=2, symbols=2, first_bundle=3), rng)
    result.epochs.append(epoch)
    return result


@case()
def desc_rejected_irq(name):
    """Malformed descriptor (K = 0) between two good jobs"""
    return rejected_between_case(name, dict(raw_iterations=0))


@case()
def axi_read_error_irq(name):
    """Descriptor read with an error response between two good jobs"""
    return rejected_between_case(name, {}, read_error_index=1)


@case()
def axi_write_error(name):
    result = new_case(name, "ci", write_error_record=0)
    rng = rng_of(name)
    epoch = Epoch()
    for index in range(3):
        epoch.add(uplink(rng, index, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1,
                         first_bundle=index), rng)
    result.epochs.append(epoch)
    return result


@case()
def tag_stray_beat(name):
    """A stray first beat with a foreign tag before the job's first beat on each input"""
    result = new_case(name, "ci", stream_delay=300)
    rng = rng_of(name)
    epoch = Epoch()
    job = uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2)
    epoch.add(job, rng)
    for stream in ("rx", "chan"):
        stray = type(epoch.beats[stream][0])(stream, -1, 1, 0x5A, 0, 1, int(rng.integers(0, 2**62)))
        epoch.beats[stream].insert(0, stray)
    result.epochs.append(epoch)
    return result


def stray_later_job_case(name, stray_stream, **knobs):
    """Three uplink jobs. While job 0 is expected, a start-of-job beat with job 2's tag arrives on
    one input and is dropped, long before job 2 is accepted and sends its own first beat. Job 1
    has the most symbols and its received vectors come slowly, so job 2's channel starts while they
    still arrive."""
    result = new_case(name, "ci", dropped_first_job=2, rx_gap=70, **knobs)
    rng = rng_of(name)
    epoch = Epoch()
    for index, symbols in enumerate((2, 16, 2)):
        epoch.add(uplink(rng, index, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=symbols,
                         first_bundle=2 * index), rng)
    stray = Beat(stray_stream, -1, 1, 2, 0, 1, int(rng.integers(0, 2**62)))
    epoch.beats[stray_stream].insert(0, stray)
    result.epochs.append(epoch)
    return result


@case()
def tag_stray_later_job(name):
    """The dropped beat and job 2's first beat are both on the channel stream"""
    return stray_later_job_case(name, "chan", first_stream=1)


@case()
def tag_stray_later_job_rx(name):
    """The dropped beat is on the received-vector stream, job 2's first beat on the channel stream"""
    return stray_later_job_case(name, "rx", first_stream=1, stream_delay=300)


@case()
def tag_wrong_zero_fill(name):
    """Job 0's received vectors carry a wrong tag, so the job completes zero-filled when job 1 starts"""
    result = new_case(name, "ci", stream_delay=300)
    rng = rng_of(name)
    epoch = Epoch()
    first = uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=1)
    second = uplink(rng, 1, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=1, first_bundle=2)
    epoch.add(first, rng)
    epoch.add(second, rng)
    for beat in epoch.beats["rx"]:
        if beat.job == 0:
            beat.tag = 0x77
    result.epochs.append(epoch)
    return result


def cut_by_next_job(epoch, stream, job, keep):
    """Job's beats on one stream end after keep beats, so the next job's first beat follows"""
    beats = epoch.beats[stream]
    own = [n for n, beat in enumerate(beats) if beat.job == job.index]
    del beats[own[keep] : own[-1] + 1]


def next_job_cut_case(name, stream, first, second, keep, cut_framing):
    """Job 0's input on one stream stops after keep beats and job 1's first beat arrives in the
    middle of job 0. The streams wait 300 cycles, so that both descriptors are accepted first."""
    result = new_case(name, "ci", stream_delay=300, cut_job=0, cut_framing=cut_framing)
    rng = rng_of(name)
    epoch = Epoch()
    job = first(rng, 0)
    epoch.add(job, rng)
    epoch.add(second(rng, 1), rng)
    cut_by_next_job(epoch, stream, job, keep)
    result.epochs.append(epoch)
    return result


@case()
def tag_next_job_mid_rx(name):
    """Job 1's first received-vector beat in place of the second beat of job 0's RE 7"""
    return next_job_cut_case(
        name, "rx",
        lambda rng, index: uplink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2),
        lambda rng, index: uplink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                  first_bundle=2),
        15, 1)


@case()
def tag_next_job_rx_boundary(name):
    """Job 1's first received-vector beat after job 0's RE 4, in the middle of symbol 0"""
    return next_job_cut_case(
        name, "rx",
        lambda rng, index: uplink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2),
        lambda rng, index: uplink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                  first_bundle=2),
        8, 0)


@case()
def tag_next_job_last_re(name):
    """Job 1's first received-vector beat in place of the second beat of job 0's last RE"""
    return next_job_cut_case(
        name, "rx",
        lambda rng, index: uplink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2),
        lambda rng, index: uplink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                  first_bundle=2),
        23, 1)


@case()
def tag_next_job_last_re_whole(name):
    """Job 1's first received-vector beat in place of the first beat of job 0's last RE"""
    return next_job_cut_case(
        name, "rx",
        lambda rng, index: uplink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2),
        lambda rng, index: uplink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                  first_bundle=2),
        22, 0)


@case()
def tag_next_job_last_column(name):
    """Downlink job 1's first channel beat in place of the second beat of uplink job 0's last column"""
    return next_job_cut_case(
        name, "chan",
        lambda rng, index: uplink(rng, index, layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=2),
        lambda rng, index: downlink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
        23, 1)


@case()
def tag_next_job_mid_sym(name):
    """Downlink job 1's first layer-symbol beat after job 0's RE 8, in the middle of symbol 1"""
    return next_job_cut_case(
        name, "sym",
        lambda rng, index: downlink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2),
        lambda rng, index: downlink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                                    first_bundle=146),
        8, 0)


@case()
def tag_next_job_mid_chan(name):
    """Downlink job 1's first channel beat in place of the second beat of uplink job 0's column 1
    of bundle 1, so job 0's later columns are zero"""
    return next_job_cut_case(
        name, "chan",
        lambda rng, index: uplink(rng, index, layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=2),
        lambda rng, index: downlink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
        11, 1)


def uplink_12(rng, index, **fields):
    """Twelve REs of two symbols in two bundles, 24 received-vector beats"""
    return uplink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2, **fields)


def uplink_small(rng, index, **fields):
    fields.setdefault("first_bundle", 2)
    return uplink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2, **fields)


def uplink_chan_24(rng, index, **fields):
    """Three bundles of four columns, 24 channel beats"""
    return uplink(rng, index, layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=2, **fields)


def downlink_12(rng, index, **fields):
    return downlink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2, **fields)


def downlink_small(rng, index, **fields):
    fields.setdefault("first_bundle", 146)
    return downlink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2, **fields)


def start_beat(stream, tag, rng):
    """A start-of-job beat that belongs to no job of the case"""
    return Beat(stream, -1, 1, tag, 0, 0, int(rng.integers(0, 2**62)))


def late_next_job_case(name, stream, first, second, keep, cut_framing):
    """As next_job_cut_case, but job 1's descriptor is posted only 200 cycles after its first beat
    has reached the port, so the beat that cuts job 0 waits for a descriptor not yet accepted"""
    result = new_case(name, "ci", cut_job=0, cut_framing=cut_framing, next_job=1)
    rng = rng_of(name)
    epoch = Epoch()
    job = first(rng, 0)
    epoch.add(job, rng)
    epoch.add(second(rng, 1), rng)
    cut_by_next_job(epoch, stream, job, keep)
    held = [n for n, beat in enumerate(epoch.beats[stream]) if beat.job == 1][0]
    result.knobs.update(late_desc=1, late_desc_stream=STREAM_INDEX[stream], late_desc_beat=held,
                        late_desc_delay=200)
    result.epochs.append(epoch)
    return result


@case()
def tag_next_job_late_mid_rx(name):
    """Job 1's first received-vector beat in place of the second beat of job 0's RE 7, before job 1's
    descriptor is posted"""
    return late_next_job_case(name, "rx", uplink_12, uplink_small, 15, 1)


@case()
def tag_next_job_late_last_re(name):
    """Job 1's first received-vector beat in place of the second beat of job 0's last RE, before job
    1's descriptor is posted"""
    return late_next_job_case(name, "rx", uplink_12, uplink_small, 23, 1)


@case()
def tag_next_job_late_last_column(name):
    """Downlink job 1's first channel beat in place of the second beat of uplink job 0's last column,
    before job 1's descriptor is posted"""
    return late_next_job_case(name, "chan", uplink_chan_24, downlink_small, 23, 1)


@case()
def tag_next_job_late_last_sym(name):
    """Downlink job 1's first layer-symbol beat in place of downlink job 0's last RE, before job 1's
    descriptor is posted. A symbol beat is a whole item, so no item is cut."""
    return late_next_job_case(name, "sym", downlink_12, downlink_small, 11, 0)


def other_start_case(name, stream, first, second, after, cut_framing, tag=0x5A, next_tag_errors=1,
                     late=False, rejected=False):
    """A start beat with a tag other than job 1's after job 0's first `after` beats on one stream,
    then the rest of job 0 and job 1. The beat ends job 0 and is then dropped as job 1's first beat,
    counted in job 1's tag_errors unless its tag is cancelled. With rejected set, a malformed
    descriptor (K = 0, no beats) sits between the two jobs and job 1 is index 2. The streams wait
    300 cycles for both descriptors, or with late set job 1's descriptor is posted 200 cycles
    after the start beat has reached the port."""
    next_index = 2 if rejected else 1
    knobs = dict(cut_job=0, cut_framing=cut_framing, next_job=next_index, next_tag_errors=next_tag_errors)
    if rejected:
        knobs["irq_recheck"] = 1
    if not late:
        knobs["stream_delay"] = 300
    result = new_case(name, "ci", **knobs)
    rng = rng_of(name)
    epoch = Epoch()
    job = first(rng, 0)
    epoch.add(job, rng)
    if rejected:
        epoch.add(uplink(rng, 1, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1, first_bundle=6,
                         raw_iterations=0), rng, send=False)
    epoch.add(second(rng, next_index), rng)
    beats = epoch.beats[stream]
    position = [n for n, beat in enumerate(beats) if beat.job == job.index][after]
    beats.insert(position, start_beat(stream, tag, rng))
    if late:
        result.knobs.update(late_desc=1, late_desc_stream=STREAM_INDEX[stream], late_desc_beat=position,
                            late_desc_delay=200)
    result.epochs.append(epoch)
    return result


@case()
def tag_other_mid_rx(name):
    """A start beat of tag 0x5A between the two beats of job 0's RE 7"""
    return other_start_case(name, "rx", uplink_12, uplink_small, 15, 1)


@case()
def tag_other_rx_boundary(name):
    """A start beat of tag 0x5A after job 0's RE 3, in the middle of symbol 0"""
    return other_start_case(name, "rx", uplink_12, uplink_small, 8, 0)


@case()
def tag_other_last_re(name):
    """A start beat of tag 0x5A between the two beats of job 0's last RE"""
    return other_start_case(name, "rx", uplink_12, uplink_small, 23, 1)


@case()
def tag_other_late_last_re(name):
    """As tag_other_last_re, with job 1's descriptor posted after the start beat has arrived"""
    return other_start_case(name, "rx", uplink_12, uplink_small, 23, 1, late=True)


@case()
def tag_cancelled_mid_rx(name):
    """A start beat with the tag of a rejected descriptor between the two beats of job 0's RE 7. It
    ends job 0 and is dropped without a tag error on the job fetched after RESTART."""
    return other_start_case(name, "rx", uplink_12, uplink_small, 15, 1, tag=1, next_tag_errors=0,
                            rejected=True)


@case()
def tag_other_mid_chan(name):
    """A start beat of tag 0x5A between the two beats of column 1 of bundle 1 of uplink job 0, so job
    0's later columns are zero"""
    return other_start_case(name, "chan", uplink_chan_24, downlink_small, 11, 1)


@case()
def tag_other_last_column(name):
    """A start beat of tag 0x5A between the two beats of uplink job 0's last column"""
    return other_start_case(name, "chan", uplink_chan_24, downlink_small, 23, 1)


@case()
def tag_other_mid_sym(name):
    """A start beat of tag 0x5A after downlink job 0's RE 2, in the middle of symbol 0"""
    return other_start_case(name, "sym", downlink_12, downlink_small, 3, 0)


@case()
def tag_other_last_sym(name):
    """A start beat of tag 0x5A ahead of downlink job 0's last RE, which follows it and is dropped"""
    return other_start_case(name, "sym", downlink_12, downlink_small, 11, 0)


def held_abort_case(name, stream, first, second, keep, stale, cut_framing, stale_before_abort=False):
    """Job 0's input on one stream stops after keep beats, and job 1's first beat follows before job
    1's descriptor is posted. The abort is written 40 cycles after job 0's last beat was taken, while
    that first beat is held, so job 0's tag is cancelled and job 1's tag is not. The next `stale`
    beats of job 0 follow the first beat, sent after ABORT_DONE together with job 1's descriptor, or
    with stale_before_abort set right behind the first beat. Then the rest of job 1 follows. Job
    1's first beat must be taken and job 0's beats dropped, never taken as job 1's data."""
    result = new_case(name, "ci", cut_job=0, cut_framing=cut_framing, next_job=1, cancelled_behind_held=1)
    rng = rng_of(name)
    before = Epoch()
    job = first(rng, 0)
    before.add(job, rng)
    after = Epoch(kind="abort", at=("in", STREAM_INDEX[stream], 0, keep, 40))
    after.add(second(rng, 1), rng)
    beats = before.beats[stream]
    tail = beats[keep:keep + stale]
    assert len(tail) == stale and all(beat.job == 0 and not beat.sof for beat in tail)
    del beats[keep:]
    own = after.beats[stream]
    if stale_before_abort:
        beats += [own[0]] + tail + own[1:]
        after.beats[stream] = []
        after.carry = {stream: 1 + len(tail) + len(own) - 1}
    else:
        beats.append(own[0])
        after.beats[stream] = tail + own[1:]
        after.carry = {stream: 1}
    result.epochs += [before, after]
    return result


@case()
def tag_held_abort_rx(name):
    """Job 1's first received-vector beat in place of the second beat of job 0's last RE, which
    arrives after ABORT_DONE"""
    return held_abort_case(name, "rx", uplink_12, uplink_small, 23, 1, 1)


@case()
def tag_held_abort_before_rx(name):
    """As tag_held_abort_rx, with job 0's beat right behind the first beat, so it waits through the
    abort"""
    return held_abort_case(name, "rx", uplink_12, uplink_small, 23, 1, 1, stale_before_abort=True)


@case()
def tag_held_abort_mid_rx(name):
    """Job 1's first received-vector beat in place of the second beat of job 0's RE 7, and the
    second beat of RE 7 and both beats of RE 8 after ABORT_DONE"""
    return held_abort_case(name, "rx", uplink_12, uplink_small, 15, 3, 1)


@case()
def tag_held_abort_chan(name):
    """Downlink job 1's first channel beat in place of the second beat of uplink job 0's last
    column, which arrives after ABORT_DONE"""
    return held_abort_case(name, "chan", uplink_chan_24, downlink_small, 23, 1, 1)


@case()
def tag_held_abort_sym(name):
    """Downlink job 1's first layer-symbol beat in place of downlink job 0's last RE, which arrives
    after ABORT_DONE"""
    return held_abort_case(name, "sym", downlink_12, downlink_small, 11, 1, 0)


@case()
def tag_lost_start_mode_change(name):
    """Uplink job 0's first received-vector beat has no start-of-job flag and job 1 is a downlink
    job, whose first beat comes on the layer-symbol stream and so cannot end job 0's wait. Both
    jobs wait until the abort, 300 cycles after job 0's last channel beat, and record status 3 with
    no RE. Job 1's layer symbols have a tag that the abort cancelled, so they are dropped uncounted
    and the next epoch's model, which carries them, gives them to no job."""
    result = new_case(name, "ci", stream_delay=300)
    rng = rng_of(name)
    before = Epoch()
    first = uplink_small(rng, 0)
    before.add(first, rng)
    before.add(downlink_small(rng, 1), rng)
    for beat in before.beats["rx"]:
        beat.sof = 0
    chan_beats = sum(1 for beat in before.beats["chan"] if beat.job == 0)
    after = Epoch(kind="abort", at=("in", STREAM_INDEX["chan"], 0, chan_beats, 300))
    reuse_jobs(rng, after, before.jobs, len(before.jobs))
    after.carry = {"sym": len(before.beats["sym"])}
    result.epochs += [before, after]
    return result


@case()
def framing_early(name):
    """TLAST one item early: a short symbol and a short column"""
    result = new_case(name, "ci")
    rng = rng_of(name)
    epoch = Epoch()
    job = uplink(rng, 0, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2)
    epoch.add(job, rng)
    rx = epoch.beats["rx"]
    per_symbol = 2 * job.subcarriers
    del rx[per_symbol - 2 : per_symbol]  # last RE of symbol 0 missing
    rx[per_symbol - 3].last = 1
    chan = epoch.beats["chan"]
    del chan[2 * job.layers - 1]  # second beat of the bundle's last column missing
    chan[2 * job.layers - 2].last = 1
    result.epochs.append(epoch)
    return result


@case()
def framing_late(name):
    """TLAST one item late: an extra RE at the end of symbol 0"""
    result = new_case(name, "ci")
    rng = rng_of(name)
    epoch = Epoch()
    job = uplink(rng, 0, layers=4, iterations=2, bundle_size=3, bundle_count=2, symbols=2)
    epoch.add(job, rng)
    rx = epoch.beats["rx"]
    per_symbol = 2 * job.subcarriers
    rx[per_symbol - 1].last = 0
    extra = [type(rx[0])("rx", 0, 0, job.tag, 0, last, int(rng.integers(0, 2**62))) for last in (0, 1)]
    rx[per_symbol:per_symbol] = extra
    result.epochs.append(epoch)
    return result


def abort_case(name, trigger, **knobs):
    result = new_case(name, "ci", **knobs)
    rng = rng_of(name)
    before = Epoch()
    before.add(uplink(rng, 0, layers=8, iterations=8, bundle_size=12, bundle_count=4, symbols=4), rng)
    before.add(downlink(rng, 1, layers=4, iterations=4, bundle_size=6, bundle_count=4, symbols=2), rng)
    after = Epoch(kind="abort", trigger=trigger)
    after.add(uplink(rng, 2, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2), rng)
    after.add(downlink(rng, 3, layers=2, iterations=2, bundle_size=2, bundle_count=1, symbols=2), rng)
    result.epochs += [before, after]
    return result


@case()
def abort_mid_job(name):
    """Abort with contexts in flight; the next jobs reuse the aborted jobs' buffer bundles"""
    return abort_case(name, 10)


@case()
def abort_open_packet(name):
    """Abort under heavy LLR backpressure, so an output packet is open"""
    return abort_case(name, 30, llr_bp=80, pre_bp=80)


# Abort at port-defined points. Events: ("in", stream, job, beats, delay) counts accepted input
# beats of a job (stream 0 rx, 1 channel, 2 symbols), ("job_out", job, beats, 0, delay) output
# beats of a job, ("record", n, 0, 0, delay) the AW handshake of the epoch's n-th record,
# ("rx_stall", cycles, 0, 0, delay) received vectors refused that many cycles in a row, and
# ("idle", 0, 0, 0, delay) the epoch complete.


def reuse_jobs(rng, epoch, aborted, first_index):
    """Small jobs on the aborted jobs' buffer bundles, one per direction that was aborted"""
    index = first_index
    for direction in (True, False):
        old = [job for job in aborted if job.uplink == direction]
        if not old:
            continue
        if direction:
            job = uplink(rng, index, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                         first_bundle=old[0].first_bundle)
        else:
            job = downlink(rng, index, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2,
                           first_bundle=old[0].first_bundle)
        epoch.add(job, rng)
        index += 1


def abort_at(name, jobs, at, kind="abort", reset_after=None, **knobs):
    """Jobs made by jobs(rng), an abort at a port event, then new jobs on the freed bundles"""
    result = new_case(name, "ci", **knobs)
    rng = rng_of(name)
    before = Epoch()
    for job in jobs(rng):
        before.add(job, rng)
    after = Epoch(kind=kind, at=at, reset_after=reset_after)
    reuse_jobs(rng, after, before.jobs, 0 if kind == "abort_reset" else len(before.jobs))
    result.epochs += [before, after]
    return result


def small_downlink(rng, index, **fields):
    params = dict(layers=2, iterations=2, bundle_size=2, bundle_count=2, symbols=2)
    params.update(fields)
    return downlink(rng, index, **params)


@case()
def abort_chan_fill(name):
    """Abort in the middle of a sixteen-layer channel fill"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=16, iterations=2, bundle_size=2, bundle_count=4, symbols=2),
        small_downlink(rng, 1),
    ], ("in", 1, 0, 50, 0))


@case()
def abort_preprocessing(name):
    """Abort two cycles after the first bundle's last column is accepted, while it is preprocessed"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=8, iterations=2, bundle_size=2, bundle_count=3, symbols=2),
    ], ("in", 1, 0, 16, 2), rx_gap=0, chan_gap=0)


@case()
def abort_table_writeback(name):
    """Abort about when the first bundle's layer table is written back"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=2),
    ], ("in", 1, 0, 8, 30), rx_gap=0, chan_gap=0)


@case()
def abort_all_contexts(name):
    """Abort once 128 REs of eight iterations are admitted, so every context of every lane is busy"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=8, iterations=8, bundle_size=12, bundle_count=8, symbols=2),
    ], ("in", 0, 0, 256, 10), rx_gap=0, chan_gap=0, llr_bp=0, rx_after_chan=1)


@case()
def abort_reorder_full(name):
    """LLR stream stalled until received vectors are refused for 400 cycles, then abort and release"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=1, bundle_size=12, bundle_count=4, symbols=8),
    ], ("rx_stall", 400, 0, 0, 0), rx_gap=0, chan_gap=0, llr_bp=0, llr_hold_abort=40)


@case()
def abort_open_packet_symbols(name):
    """Equalized symbols of twelve layers (two beats per RE) under 80% backpressure, abort mid-RE"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=12, iterations=2, bundle_size=3, bundle_count=2, symbols=3, out_symbols=1,
               snr_db=20.0),
    ], ("job_out", 0, 7, 0, 0), llr_bp=80)


@case()
def abort_record_write(name):
    """Abort two cycles after the first job's record write starts, with the second job running"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1),
        uplink(rng, 1, layers=8, iterations=4, bundle_size=6, bundle_count=4, symbols=4, first_bundle=1),
    ], ("record", 1, 0, 0, 2), llr_bp=0)


@case()
def abort_downlink(name):
    """Abort a downlink job with precoded vectors leaving under backpressure"""
    return abort_at(name, lambda rng: [
        downlink(rng, 0, layers=6, iterations=3, bundle_size=3, bundle_count=3, symbols=3),
    ], ("job_out", 0, 6, 0, 0), pre_bp=30)


@case()
def abort_mode_change(name):
    """Abort two cycles after the first symbol beat of a downlink job behind an uplink job"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
        downlink(rng, 1, layers=4, iterations=2, bundle_size=2, bundle_count=3, symbols=3),
    ], ("in", 2, 1, 1, 2), rx_gap=0, chan_gap=0, sym_gap=0)


@case()
def abort_layers_1(name):
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=1, iterations=3, bundle_size=4, bundle_count=3, symbols=3),
    ], ("job_out", 0, 10, 0, 0))


@case()
def abort_layers_16(name):
    """Sixteen layers of 16-QAM, two LLR beats per RE, abort after an odd beat"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=16, iterations=2, bundle_size=2, bundle_count=2, symbols=3, snr_db=12.0),
    ], ("job_out", 0, 5, 0, 0))


@case()
def abort_first_cycle(name):
    """New descriptors, beats and an APB access in the first cycle after ABORT_DONE"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=3),
        small_downlink(rng, 1),
    ], ("job_out", 0, 4, 0, 0), abort_first_cycle=1, rx_gap=0, chan_gap=0, sym_gap=0)


@case()
def abort_idle(name):
    """Abort with no job in flight: ABORT_DONE and no record"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1),
    ], ("idle", 0, 0, 0, 20))


@case()
def abort_twice(name):
    """ABORT written again four cycles after the first, while STATUS.ABORTING is set"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=3),
        small_downlink(rng, 1),
    ], ("job_out", 0, 6, 0, 0), abort_again=4)


@case()
def abort_reset_drain(name):
    """Reset 30 cycles into an abort, then a normal job"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=3),
        small_downlink(rng, 1),
    ], ("job_out", 0, 6, 0, 0), kind="abort_reset", reset_after=30)


@case()
def abort_desc_fetch(name):
    """Abort one cycle after the second job's descriptor read is accepted: the read completes, is
    discarded and is made again after ABORT_DONE, so the second job runs in full"""
    result = new_case(name, "ci", desc_early=4, axi_latency=8)
    rng = rng_of(name)
    before = Epoch()
    first = uplink(rng, 0, layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=3)
    before.add(first, rng)
    after = Epoch(kind="abort", at=("desc", 2, 0, 0, 1))
    after.add(uplink(rng, 1, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2, first_bundle=8), rng)
    reuse_jobs(rng, after, before.jobs, 2)
    result.epochs += [before, after]
    return result


@case()
def abort_own_desc_fetch(name):
    """Abort one cycle after the read of the epoch's second descriptor is accepted. The read is
    discarded, so job 1 is not aborted: it is read again after ABORT_DONE and runs in full ahead
    of the next epoch's job."""
    result = new_case(name, "ci", axi_latency=8, expect_deferred=1)
    rng = rng_of(name)
    before = Epoch()
    before.add(uplink(rng, 0, layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=3), rng)
    before.add(uplink(rng, 1, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2, first_bundle=8), rng)
    after = Epoch(kind="abort", at=("desc", 2, 0, 0, 1))
    reuse_jobs(rng, after, before.jobs[:1], 2)
    result.epochs += [before, after]
    return result


@case()
def abort_halted(name):
    """Abort while a rejected descriptor's record waits behind the running job: the error record
    follows the aborted job's record and the ring stays halted"""
    result = new_case(name, "ci")
    rng = rng_of(name)
    before = Epoch()
    first = uplink(rng, 0, layers=4, iterations=3, bundle_size=3, bundle_count=2, symbols=3)
    before.add(first, rng)
    before.add(uplink(rng, 1, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1, first_bundle=6,
                      raw_layers=0), rng, send=False)
    after = Epoch(kind="abort", at=("job_out", 0, 6, 0, 0))
    reuse_jobs(rng, after, [first], 2)
    result.epochs += [before, after]
    return result


@case()
def abort_no_input(name):
    """Abort 150 cycles after the descriptors are posted, with every input stream held back"""
    return abort_at(name, lambda rng: [
        uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2),
        small_downlink(rng, 1),
    ], ("cycle", 0, 0, 0, 150), stream_delay=1000)


@case()
def abort_input_saturation(name):
    """Received vectors that saturate in alignment, taken back to back, and an abort in the cycle
    an RE is taken, long before any result of the job reaches the output side"""
    def jobs(rng):
        job = Job(index=0, layers=4, iterations=8, bundle_size=12, bundle_count=2, symbols=2, noise=0.05)
        fill_rayleigh(job, rng)
        fill_uplink_data(job, rng, fixed_exponent=0, e_ref=-4)
        return [job]
    return abort_at(name, jobs, ("in", 0, 0, 21, 0), rx_gap=0, chan_gap=0, rx_after_chan=1,
                    expect_re_at_abort=1)


# Aborts placed against an errored input beat. The event ("beat", stream, position, offset, delay)
# holds beat `position` of the running epoch's stream at its source until every beat ahead of it
# has been taken and `delay` cycles have passed. The abort is then written so that the beat, put on
# the port at once, is taken `offset` cycles from the abort's edge (ahead of the edge for a negative
# offset). The testbench checks that it fell on that side of the edge.


def saturating_uplink(rng, index, **fields):
    """Received vectors aligned up by four bits, so that many of their components saturate"""
    params = dict(layers=4, iterations=2, bundle_size=3, bundle_count=1, symbols=3)
    params.update(fields)
    job = Job(index=index, noise=0.05, **params)
    fill_rayleigh(job, rng)
    fill_uplink_data(job, rng, fixed_exponent=0, e_ref=-4)
    return job


def column_uplink(rng, index, **fields):
    """Three one-subcarrier bundles of four columns, 24 channel beats"""
    return uplink(rng, index, layers=4, iterations=2, bundle_size=1, bundle_count=3, symbols=1, **fields)


def symbol_downlink(rng, index, **fields):
    """Three symbols of three REs, 9 layer-symbol beats"""
    return downlink(rng, index, layers=4, iterations=2, bundle_size=3, bundle_count=1, symbols=3, **fields)


def early_tlast(position):
    """TLAST on beat `position`, and the rest of its packet left out"""
    def damage(epoch, stream, jobs, rng):
        beats = epoch.beats[stream]
        end = position
        while not beats[end].last:
            end += 1
        del beats[position + 1 : end + 1]
        beats[position].last = 1
        return position
    return damage


def late_tlast(position, extra):
    """TLAST missing on beat `position`, the end of a packet, and `extra` beats of the job after it,
    the last of them with TLAST"""
    def damage(epoch, stream, jobs, rng):
        beats = epoch.beats[stream]
        assert beats[position].last
        beats[position].last = 0
        added = [Beat(stream, beats[position].job, 0, beats[position].tag, 0, int(n == extra - 1),
                      int(rng.integers(0, 2**62))) for n in range(extra)]
        beats[position + 1 : position + 1] = added
        return position
    return damage


def cut_by_next(keep):
    """The first job's beats end after `keep`, so that the second job's first beat cuts it"""
    def damage(epoch, stream, jobs, rng):
        cut_by_next_job(epoch, stream, jobs[0], keep)
        return keep
    return damage


def stray_start(position, tag=0x5A):
    def damage(epoch, stream, jobs, rng):
        epoch.beats[stream].insert(position, start_beat(stream, tag, rng))
        return position
    return damage


def errored_abort_case(name, stream, make_jobs, points, last, delay=30, **knobs):
    """One epoch per point (damage, shift, offset): fresh jobs from make_jobs(rng, index) with
    their stream damaged, and an abort placed against the beat `shift` beats after the errored
    one. The last epoch's jobs, damaged by `last` if given, run to the end."""
    settings = {f"{stream}_gap": 0}
    settings.update(knobs)
    result = new_case(name, "ci", **settings)
    rng = rng_of(name)
    index = 0
    at = None
    for damage, shift, offset in points + [(last, None, None)]:
        epoch = Epoch() if at is None else Epoch(kind="abort", at=at)
        jobs = make_jobs(rng, index)
        for job in jobs:
            epoch.add(job, rng)
        index += len(jobs)
        position = damage(epoch, stream, jobs, rng) if damage is not None else None
        if shift is not None:
            at = ("beat", STREAM_INDEX[stream], position + shift, offset, delay)
        result.epochs.append(epoch)
    return result


@case()
def abort_early_tlast_rx(name):
    """Early TLAST on the second beat of RE 1 of symbol 1 (one RE padded) and on its first beat
    (the RE cut and one more padded), the abort 6 cycles after it is taken and before it, and
    while RE 0 of symbol 2 is half taken"""
    return errored_abort_case(
        name, "rx", lambda rng, index: [saturating_uplink(rng, index)],
        [(early_tlast(9), 0, -6), (early_tlast(9), 0, 2), (early_tlast(8), 0, -6), (early_tlast(8), 2, 2)],
        early_tlast(8))


@case()
def abort_early_tlast_edge_rx(name):
    """Early TLAST taken at the abort's edge (on the second and on the first beat of RE 1 of symbol
    1) and one or two cycles ahead of it (on the first beat of RE 0, which is cut and two more REs
    padded, and on its second beat)"""
    return errored_abort_case(
        name, "rx", lambda rng, index: [saturating_uplink(rng, index)],
        [(early_tlast(9), 0, 0), (early_tlast(8), 0, 0), (early_tlast(6), 0, -1), (early_tlast(7), 0, -1),
         (early_tlast(6), 0, -2)],
        early_tlast(6))


@case()
def abort_early_tlast_chan(name):
    """Early TLAST on the second beat of column 2 of bundle 1 (one column padded) and on its first
    beat (the column cut and one more padded), aborts 6 cycles after it and before it, and while
    column 0 of bundle 2 is half taken"""
    return errored_abort_case(
        name, "chan", lambda rng, index: [column_uplink(rng, index)],
        [(early_tlast(13), 0, -6), (early_tlast(13), 0, 2), (early_tlast(12), 0, -6), (early_tlast(12), 2, 2)],
        early_tlast(13))


@case()
def abort_early_tlast_edge_chan(name):
    """Early TLAST taken at the abort's edge (on the second and on the first beat of column 2 of
    bundle 1) and one or three cycles ahead of it (on the first beat of column 0, which is cut and
    three more columns padded)"""
    return errored_abort_case(
        name, "chan", lambda rng, index: [column_uplink(rng, index)],
        [(early_tlast(13), 0, 0), (early_tlast(12), 0, 0), (early_tlast(8), 0, -1), (early_tlast(8), 0, -3)],
        early_tlast(8))


@case()
def abort_early_tlast_sym(name):
    """Early TLAST on RE 1 (one RE padded) and RE 0 (two padded) of symbol 1 of a downlink job,
    aborts 6 cycles after it and before it, with precoded vectors under backpressure"""
    return errored_abort_case(
        name, "sym", lambda rng, index: [symbol_downlink(rng, index)],
        [(early_tlast(4), 0, -6), (early_tlast(4), 0, 2), (early_tlast(3), 0, -6)],
        early_tlast(4), pre_bp=60)


@case()
def abort_early_tlast_edge_sym(name):
    """Early TLAST on a downlink job's layer symbols taken at the abort's edge (RE 1 of symbol 1)
    and one or two cycles ahead of it (RE 0, two REs padded)"""
    return errored_abort_case(
        name, "sym", lambda rng, index: [symbol_downlink(rng, index)],
        [(early_tlast(4), 0, 0), (early_tlast(3), 0, -1), (early_tlast(3), 0, -2)],
        early_tlast(3))


@case()
def abort_late_tlast_rx(name):
    """TLAST missing at the end of symbol 1 and three received-vector beats dropped up to the next
    TLAST (two items): aborts before the first dropped beat, at each of the three, and after the
    last"""
    return errored_abort_case(
        name, "rx", lambda rng, index: [saturating_uplink(rng, index)],
        [(late_tlast(11, 3), 1, 2), (late_tlast(11, 3), 1, 0), (late_tlast(11, 3), 2, 0),
         (late_tlast(11, 3), 3, 0), (late_tlast(11, 3), 3, -6)],
        late_tlast(11, 3))


@case()
def abort_late_tlast_chan(name):
    """TLAST missing at the end of bundle 1 and three channel beats dropped up to the next TLAST,
    aborts before, at each dropped beat and after, each ABORT written twice"""
    return errored_abort_case(
        name, "chan", lambda rng, index: [column_uplink(rng, index)],
        [(late_tlast(15, 3), 1, 2), (late_tlast(15, 3), 1, 0), (late_tlast(15, 3), 2, 0),
         (late_tlast(15, 3), 3, 0), (late_tlast(15, 3), 3, -6)],
        late_tlast(15, 3), abort_again=4)


@case()
def abort_late_tlast_sym(name):
    """TLAST missing at the end of symbol 1 of a downlink job and two layer-symbol beats dropped,
    aborts before, at each dropped beat and after"""
    return errored_abort_case(
        name, "sym", lambda rng, index: [symbol_downlink(rng, index)],
        [(late_tlast(5, 2), 1, 2), (late_tlast(5, 2), 1, 0), (late_tlast(5, 2), 2, 0),
         (late_tlast(5, 2), 2, -6)],
        late_tlast(5, 2))


@case()
def abort_cut_rx(name):
    """Job 1's first received-vector beat in place of the second beat of RE 1 of job 0's symbol 1,
    taken 80 cycles ahead of the abort, on offer at its edge and sent after it, then the same on
    the RE boundary, under heavy LLR backpressure"""
    def jobs(rng, index):
        return [saturating_uplink(rng, index),
                uplink(rng, index + 1, layers=2, iterations=2, bundle_size=2, bundle_count=1, symbols=2,
                       first_bundle=2)]
    return errored_abort_case(
        name, "rx", jobs,
        [(cut_by_next(9), 0, -80), (cut_by_next(9), 0, 0), (cut_by_next(9), 0, 2),
         (cut_by_next(8), 0, 0)],
        cut_by_next(9), llr_bp=80)


@case()
def abort_cut_chan(name):
    """Downlink job 1's first channel beat in place of the second beat of column 1 of bundle 1 of
    uplink job 0, taken ahead of the abort, on offer at its edge and sent after it"""
    def jobs(rng, index):
        return [column_uplink(rng, index),
                downlink(rng, index + 1, layers=2, iterations=2, bundle_size=2, bundle_count=1, symbols=2,
                         first_bundle=146)]
    return errored_abort_case(
        name, "chan", jobs,
        [(cut_by_next(11), 0, -80), (cut_by_next(11), 0, 0), (cut_by_next(11), 0, 2)],
        cut_by_next(11))


@case()
def abort_cut_sym(name):
    """Downlink job 1's first layer-symbol beat after RE 0 of symbol 1 of downlink job 0, taken
    ahead of the abort, on offer at its edge and sent after it"""
    def jobs(rng, index):
        return [symbol_downlink(rng, index),
                downlink(rng, index + 1, layers=2, iterations=2, bundle_size=2, bundle_count=1, symbols=2,
                         first_bundle=146)]
    return errored_abort_case(
        name, "sym", jobs,
        [(cut_by_next(4), 0, -80), (cut_by_next(4), 0, 0), (cut_by_next(4), 0, 2)],
        cut_by_next(4))


@case()
def abort_stray_rx(name):
    """A start beat of tag 0x5A ahead of job 0's received vectors, dropped into its tag_errors 10
    cycles before the abort. In the next epoch the same beat comes one cycle after the abort's
    edge, so it waits through the abort with job 1's vectors behind it, and is dropped into the
    tag_errors of job 2, which runs to the end."""
    result = errored_abort_case(
        name, "rx", lambda rng, index: [saturating_uplink(rng, index)],
        [(stray_start(0), 0, -10), (stray_start(0), 0, 1)], None, delay=150)
    held, last = result.epochs[1], result.epochs[2]
    last.carry = {"rx": len(held.beats["rx"])}
    return result


@case()
def admission_double_retry(name):
    """LLR stream stalled 6,000 cycles, so the reorder buffer and result FIFOs fill and results
    retry for credits turn after turn, then released"""
    return one_job_case(name, "ci", dict(layers=8, iterations=3, bundle_size=12, bundle_count=4, symbols=8),
                        knobs=dict(rx_gap=0, chan_gap=0, llr_bp=0, llr_hold=6000, latency_report=1,
                                   expect_rx_stall=3000))


# Channel buffer SRAM port, fill bus and reorder bank writes


def writeback_fill_case(name, layers, iterations, bundle_count, **knobs):
    """One-subcarrier bundles whose received vectors already wait at the port, so that the fills of
    a bundle for its REs follow right behind its layer-table write-back"""
    settings = dict(rx_gap=0, chan_gap=0, llr_bp=0)
    settings.update(knobs)
    return one_job_case(name, "ci", dict(layers=layers, iterations=iterations, bundle_size=1,
                                         bundle_count=bundle_count, symbols=2, snr_db=15.0), knobs=settings)


@case()
def chan_writeback_fill_u1(name):
    return writeback_fill_case(name, 1, 3, 96)


@case()
def chan_writeback_fill_k8(name):
    """Busier lanes spread the fills over the first 30 cycles after each write-back"""
    return writeback_fill_case(name, 1, 8, 96, chan_gap=20)


@case()
def chan_writeback_fill_u2(name):
    return writeback_fill_case(name, 2, 8, 96)


def handover_case(name, layers, bundle_size, bundle_count, symbols):
    """Slots back to back on the same buffer bundles with short symbols. Each slot's channel is
    written faster than the slot before reads its last symbol, so the first column of a bundle
    waits at the writer for the bundle's release."""
    result = new_case(name, "ci", rx_gap=0, chan_gap=0, llr_bp=0)
    rng = rng_of(name)
    epoch = Epoch()
    for index, count in enumerate(layers):
        epoch.add(uplink(rng, index, layers=count, iterations=1 + index % 2, bundle_size=bundle_size,
                         bundle_count=bundle_count, symbols=symbols, first_bundle=20), rng)
    result.epochs.append(epoch)
    return result


@case()
def chan_handover_u1(name):
    return handover_case(name, [1, 1, 1], 2, 12, 2)


@case()
def chan_handover_s1(name):
    return handover_case(name, [1, 1, 1], 2, 12, 1)


@case()
def chan_handover_mixed(name):
    return handover_case(name, [1, 2, 1, 2], 3, 8, 1)


def sweep_target(rng, index, first_bundle, kind):
    """A job whose channel is still streaming in while its bundles are filled into lanes"""
    if kind == "fill":
        return uplink(rng, index, layers=1, iterations=3, bundle_size=1, bundle_count=96, symbols=1,
                      first_bundle=first_bundle)
    fields = dict(layers=8, iterations=2, bundle_size=2, bundle_count=12, symbols=2, first_bundle=first_bundle)
    if kind == "downlink":
        return downlink(rng, index, **fields)
    return uplink(rng, index, **fields)


def abort_sweep_case(name, kind, trigger_beats, delays, **knobs):
    """One abort per epoch, at consecutive delays after a channel beat of the running target job.
    Every epoch starts with a small job on the bundles the last target had taken, which must finish
    before the target is aborted, so each abort is followed by a job checked in full."""
    settings = dict(rx_gap=0, chan_gap=0, sym_gap=0, llr_bp=0, pre_bp=0, axi_latency=2, desc_size=128,
                    cpl_size=256, complete_before_abort=1)
    settings.update(knobs)
    result = new_case(name, "ci", **settings)
    rng = rng_of(name)
    maker = downlink if kind == "downlink" else uplink
    base = 144 if kind == "downlink" else 0
    span = 96 if kind == "fill" else 16
    index = 0
    target = None
    for n in range(len(delays) + 1):
        if target is None:
            epoch = Epoch()
            check_bundle = base + 2 * span
        else:
            epoch = Epoch(kind="abort", at=("in", 1, target.index, trigger_beats, delays[n - 1]))
            check_bundle = target.first_bundle
        epoch.add(maker(rng, index, layers=2, iterations=1, bundle_size=1, bundle_count=1, symbols=1,
                        first_bundle=check_bundle), rng)
        index += 1
        if n < len(delays):
            target = sweep_target(rng, index, base + span * (n % 2), kind)
            epoch.add(target, rng)
            index += 1
        result.epochs.append(epoch)
    return result


@case()
def abort_sweep_fill(name):
    """Aborts while one-layer bundles are written, preprocessed and filled for their REs"""
    return abort_sweep_case(name, "fill", 170, range(1, 41), split=288)


@case()
def abort_sweep_chan(name):
    """Aborts while eight-layer columns are written and preprocessing fills run"""
    return abort_sweep_case(name, "chan", 120, range(1, 41))


@case()
def abort_sweep_downlink(name):
    return abort_sweep_case(name, "downlink", 112, range(1, 41))


def bank_pair_case(name, layers, bundle_size, bundle_count, symbols, **knobs):
    """REs of one iteration on all eight lanes, whose results reach the reorder buffer together,
    while the LLR sink takes a beat in about one cycle of five"""
    settings = dict(rx_gap=0, chan_gap=0, llr_bp=80)
    settings.update(knobs)
    return one_job_case(name, "ci", dict(layers=layers, iterations=1, bundle_size=bundle_size,
                                         bundle_count=bundle_count, symbols=symbols, modulation=[0] * 16,
                                         snr_db=10.0), knobs=settings)


@case()
def up_bank_pairs_u1(name):
    return bank_pair_case(name, 1, 6, 16, 4, rx_after_chan=1)


@case()
def up_bank_pairs_u2(name):
    return bank_pair_case(name, 2, 6, 16, 4)


@case()
def up_bank_pairs_long(name):
    return bank_pair_case(name, 1, 12, 8, 8, rx_after_chan=1)


def last_beat_pair(rng, index):
    """An uplink job of twelve one-beat REs and a downlink job whose outputs wait behind it"""
    first = uplink(rng, index, mode=MODE_BOX, layers=4, iterations=8, bundle_size=3, bundle_count=1, symbols=4,
                   first_bundle=index % 100, modulation=[0, 1] * 8)
    second = downlink(rng, index + 1, layers=1, iterations=2, antennas=32, bundle_size=7, bundle_count=1,
                      symbols=1, first_bundle=144 + index % 100)
    return [first, second]


@case()
def abort_last_beat(name):
    """An abort whose APB write completes in the cycle that the first job's last LLR beat is
    accepted, with the second job in flight. The first job is complete and gets status 0, the
    second is aborted."""
    result = new_case(name, "ci", rx_gap=0, chan_gap=0, sym_gap=0, llr_bp=0, pre_bp=0, desc_size=64, cpl_size=64)
    rng = rng_of(name)
    index = 0
    at = None
    for beats, delay in [(9, 1), (None, None)]:
        epoch = Epoch() if at is None else Epoch(kind="abort", at=at)
        for job in last_beat_pair(rng, index):
            epoch.add(job, rng)
        if beats is not None:
            at = ("job_out", index, beats, 0, delay)
        index += 2
        result.epochs.append(epoch)
    return result


@case()
def abort_after_last_beat(name):
    """An abort whose APB write completes just after the last precoded beat of the second of two
    jobs and before the first job's record is written. Both jobs are complete, so ABORT_DONE need
    not wait for the second job's status-0 record, which may follow it."""
    result = new_case(name, "ci", rx_gap=0, chan_gap=0, sym_gap=0, llr_bp=0, pre_bp=0, desc_size=64, cpl_size=64)
    rng = rng_of(name)
    before = Epoch()
    before.add(last_beat_pair(rng, 0)[0], rng)
    before.add(downlink(rng, 1, layers=16, iterations=1, bundle_size=1, bundle_count=1, symbols=1,
                        first_bundle=287), rng)
    after = Epoch(kind="abort", at=("job_out", 1, 1, 0, 1))
    for job in last_beat_pair(rng, 2):
        after.add(job, rng)
    result.epochs += [before, after]
    return result


@case()
def desc_rejected_write_error(name):
    """A malformed descriptor whose record write ends with an error response, then a good job"""
    result = new_case(name, "ci", write_error_record=0, stream_delay=300)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 0, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1, raw_layers=0), rng,
              send=False)
    epoch.add(uplink(rng, 1, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2, first_bundle=1), rng)
    result.epochs.append(epoch)
    return result


# AXI4 memory behaving as interconnects and memory controllers do


def subordinate_jobs(rng, epoch):
    """Five short jobs of every mode, so that reads and record writes follow each other closely"""
    epoch.add(uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2), rng)
    epoch.add(downlink(rng, 1, layers=3, iterations=2, bundle_size=2, bundle_count=1, symbols=2), rng)
    epoch.add(uplink(rng, 2, mode=MODE_BOX, layers=2, iterations=3, bundle_size=3, bundle_count=1, symbols=1,
                     first_bundle=2), rng)
    epoch.add(uplink(rng, 3, layers=1, iterations=1, bundle_size=1, bundle_count=1, symbols=1, first_bundle=3), rng)
    epoch.add(downlink(rng, 4, layers=2, iterations=1, bundle_size=1, bundle_count=2, symbols=1, first_bundle=145),
              rng)


def subordinate_case(name, **knobs):
    result = new_case(name, "ci", **knobs)
    rng = rng_of(name)
    epoch = Epoch()
    subordinate_jobs(rng, epoch)
    result.epochs.append(epoch)
    return result


@case()
def axi_aw_after_wvalid(name):
    """AWREADY only once the burst's WVALID has been seen"""
    return subordinate_case(name, axi_aw_rule=AW_AFTER_WVALID)


@case()
def axi_aw_after_wlast(name):
    """AWREADY only after the burst's WLAST beat was taken, so every record's data goes first"""
    return subordinate_case(name, axi_aw_rule=AW_AFTER_WLAST, axi_min_late_addresses=5,
                            axi_min_early_beats=5 * 16)


@case()
def axi_w_ahead(name):
    """W beats taken ahead of a slow AW channel"""
    return subordinate_case(name, axi_w_ahead=1, axi_aw_gap=80, axi_gap_length=8, axi_min_early_beats=1)


@case()
def axi_slow_channels(name):
    """Long gaps on every AXI4 channel and the longest read and write latency"""
    return subordinate_case(name, axi_ar_gap=80, axi_r_gap=80, axi_aw_gap=80, axi_w_gap=80, axi_b_gap=80,
                            axi_gap_length=16, axi_latency=40)


@case()
def axi_random_subordinate_a(name):
    """Uplink and downlink jobs under a random memory, aborted at the first record write, then new
    jobs on their bundles. Both jobs are accepted before the abort, as the testbench needs."""
    knobs = axi_subordinate_knobs(rng_of(name + "/axi"))
    return abort_at(name, lambda rng: [
        random_uplink_job(rng, 0, 0, box=True),
        small_downlink(rng, 1, layers=5, iterations=3, bundle_size=4, bundle_count=3, first_bundle=144),
    ], ("record", 1, 0, 0, 2), axi_latency=20, **knobs)


@case()
def axi_random_subordinate_b(name):
    """Jobs of every mode under a random memory, with an error response on a read of descriptor 2"""
    knobs = axi_subordinate_knobs(rng_of(name + "/axi"))
    return random_case(name, "ci", 6, box=True, with_downlink=True, read_error_index=2, stream_delay=300,
                       axi_latency=12, **knobs)


@case()
def axi_read_decerr_beat(name):
    """DECERR on beat 3 of the read of descriptor 1, every other beat OKAY"""
    return subordinate_case(name, read_error_index=1, axi_read_error_beat=3, axi_decerr=1, stream_delay=300)


@case()
def axi_write_decerr(name):
    """DECERR on the write response of the second record"""
    return subordinate_case(name, write_error_record=1, axi_decerr=1)


# Input timeout, ring sizes and the full completion ring at an abort

TIMEOUT = 600


def job_beats(epoch, stream, index):
    return sum(1 for beat in epoch.beats[stream] if beat.job == index)


def lost_start_timeout_case(name, first, followers):
    """Job 0's first beat on its data stream has lost its start-of-job flag and the jobs after it
    take their data from the other stream, so only the input timeout can end job 0's wait. Its
    beats are dropped uncounted, and it is completed with zero-filled REs or symbols, status 0 and
    flag bit 5 only."""
    result = new_case(name, "ci", input_timeout=TIMEOUT)
    rng = rng_of(name)
    epoch = Epoch()
    job = first(rng, 0)
    epoch.add(job, rng)
    for index, follower in enumerate(followers, start=1):
        epoch.add(follower(rng, index), rng)
    stream = "rx" if job.uplink else "sym"
    for beat in epoch.beats[stream]:
        if beat.job == 0:
            beat.sof = 0
    epoch.timeouts = {stream: [sum(1 for beat in epoch.beats[stream] if beat.job == 0)]}
    result.epochs.append(epoch)
    return result


@case()
def timeout_lost_start_mode_change(name):
    return lost_start_timeout_case(name, uplink_small, [
        downlink_small,
        lambda rng, index: downlink_small(rng, index, first_bundle=150),
    ])


@case()
def timeout_lost_start_mode_change_down(name):
    return lost_start_timeout_case(name, downlink_small, [
        uplink_small,
        lambda rng, index: uplink_small(rng, index, first_bundle=6),
    ])


def late_timeout_case(name, position, reference):
    """Uplink jobs 0 and 1, with job 0's received vectors held from beat `position` on for 900
    cycles, so INPUT_TIMEOUT 600 ends job 0's input there and cancels tag 0 on the stream. The
    beats of job 0 that come later are dropped uncounted as they arrive, while job 1 waits for its
    first beat."""
    result = new_case(name, "ci", input_timeout=TIMEOUT)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink_small(rng, 0), rng)
    epoch.add(uplink_small(rng, 1, first_bundle=6), rng)
    epoch.timeouts = {"rx": [position]}
    epoch.pauses = [("rx", position, TIMEOUT + 300, reference)]
    epoch.ended = [("rx", position, job_beats(epoch, "rx", 0) - position)]
    result.epochs.append(epoch)
    return result


@case()
def timeout_cut_mid_re(name):
    """The timeout cuts job 0 after the first beat of its sixth RE: that RE is completed with zeros
    and counted once in framing_errors, the rest are zero-filled, and the job gets status 0 with
    flag bit 5. Job 0's last five beats are dropped uncounted, and job 1 runs in full."""
    return late_timeout_case(name, 11, -1)


@case()
def timeout_late_first_beat(name):
    """Job 0's first beat comes 900 cycles after its descriptor read, so the timeout has zero-filled
    job 0 and job 1 waits. Tag 0 is cancelled on the received-vector stream, so the late first beat
    is dropped uncounted like job 0's other beats, and job 1 runs whole with no tag error."""
    return late_timeout_case(name, 0, 0)


@case()
def timeout_gaps_not_cut(name):
    """Idle gaps of 500 cycles, 100 short of INPUT_TIMEOUT, before the first beat after each
    descriptor read, inside a two-beat item, between items, between symbols and between channel
    columns and bundles. Nothing is cut."""
    result = new_case(name, "ci", input_timeout=TIMEOUT)
    rng = rng_of(name)
    epoch = Epoch()
    first = uplink(rng, 0, layers=4, iterations=2, bundle_size=2, bundle_count=2, symbols=2)
    second = downlink(rng, 1, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2)
    third = uplink(rng, 2, layers=2, iterations=1, bundle_size=3, bundle_count=1, symbols=2, first_bundle=4)
    for job in (first, second, third):
        epoch.add(job, rng)
    gap = TIMEOUT - 100
    rx_per_symbol = 2 * first.subcarriers
    third_rx = 2 * first.re_count
    third_chan = 2 * first.layers * first.bundle_count + 2 * second.layers * second.bundle_count
    epoch.pauses = [
        ("rx", 0, gap, 0),
        ("rx", 1, gap, -1),
        ("rx", 4, gap, -1),
        ("rx", rx_per_symbol, gap, -1),
        ("rx", rx_per_symbol + 3, gap, -1),
        ("rx", third_rx, gap, 2),
        ("rx", third_rx + 2 * third.subcarriers, gap, -1),
        ("chan", 3, gap, -1),
        ("chan", 2 * first.layers, gap, -1),
        ("chan", third_chan, gap, 2),
        ("sym", 0, gap, 1),
        ("sym", 2, gap, -1),
        ("sym", second.subcarriers, gap, -1),
    ]
    result.epochs.append(epoch)
    return result


@case()
def timeout_stall_not_counted(name):
    """The LLR stream is held for 3,000 cycles, so the block refuses received vectors for far longer
    than INPUT_TIMEOUT. TREADY is low all that time, so nothing is cut."""
    return one_job_case(name, "ci", dict(layers=4, iterations=1, bundle_size=12, bundle_count=4, symbols=8),
                        knobs=dict(input_timeout=TIMEOUT, rx_gap=0, chan_gap=0, llr_bp=0, llr_hold=3000,
                                   latency_report=1, expect_rx_stall=2 * TIMEOUT))


@case()
def timeout_meets_abort(name):
    """Three epochs at INPUT_TIMEOUT 1,000. Job 0's received vectors stop after 11 beats and the
    abort comes 500 idle cycles later, with the LLR stream held until 700 cycles after the write,
    so the abort wins: no flag bit 5, and an idle count that kept running through the abort would
    cut the job. In the next epoch job 2's vectors stop inside an RE, the timeout ends them (one
    framing error, flag bit 5), and the abort follows while job 2's LLRs are still held, so its
    status-3 record keeps flag bit 5. The last epoch runs jobs 4 and 5 to the end, with job 4's
    first beat 700 cycles after its descriptor read."""
    timeout = 1000
    result = new_case(name, "ci", input_timeout=timeout, llr_hold_abort=700)
    rng = rng_of(name)
    keep = 11

    idle = Epoch()
    idle.add(uplink_small(rng, 0), rng)
    idle.add(downlink_small(rng, 1), rng)
    idle.beats["rx"] = idle.beats["rx"][:keep]

    timed = Epoch(kind="abort", at=("in", STREAM_INDEX["rx"], 0, keep, 500))
    timed.add(uplink_small(rng, 2), rng)
    timed.add(downlink_small(rng, 3), rng)
    timed.beats["rx"] = timed.beats["rx"][:keep]
    timed.timeouts = {"rx": [keep]}
    timed.llr_hold = 2500

    last = Epoch(kind="abort", at=("in", STREAM_INDEX["rx"], 2, keep, timeout + 400))
    last.add(uplink_small(rng, 4), rng)
    last.add(downlink_small(rng, 5), rng)
    last.pauses = [("rx", 0, 700, 0)]
    result.epochs += [idle, timed, last]
    return result


@case()
def timeout_off(name):
    """INPUT_TIMEOUT 0 and idle gaps of 3,000 cycles inside an RE, between symbols and before a
    downlink job's first layer-symbol beat: nothing is cut"""
    result = new_case(name, "ci")
    rng = rng_of(name)
    epoch = Epoch()
    first = uplink_small(rng, 0)
    epoch.add(first, rng)
    epoch.add(downlink_small(rng, 1), rng)
    epoch.pauses = [
        ("rx", 3, 3000, -1),
        ("rx", 2 * first.subcarriers, 3000, -1),
        ("sym", 0, 3000, 1),
    ]
    result.epochs.append(epoch)
    return result


def two_uplink_epoch(rng):
    epoch = Epoch()
    epoch.add(uplink_small(rng, 0), rng)
    epoch.add(uplink_small(rng, 1, first_bundle=6), rng)
    return epoch


@case()
def timeout_lowered_above_count(name):
    """INPUT_TIMEOUT 5,000, and job 0's received vectors held for 1,500 cycles after the first beat
    of RE 4. INPUT_TIMEOUT is written to 1,000 about 700 cycles into the gap, so the count that
    keeps running reaches the new value and cuts RE 4, while a count restarted by the write would
    not reach it before the gap ends. A gap of 800 cycles in job 1 stays whole."""
    result = new_case(name, "ci", input_timeout=5000)
    rng = rng_of(name)
    epoch = two_uplink_epoch(rng)
    epoch.timeouts = {"rx": [9]}
    epoch.pauses = [("rx", 9, 1500, -1), ("rx", 21, 800, -1)]
    epoch.timeout_writes = [("rx", 9, 700, -1, 1000)]
    result.epochs.append(epoch)
    return result


@case()
def timeout_lowered_below_count(name):
    """INPUT_TIMEOUT 3,000, and job 0's received vectors held for 1,300 cycles before its last RE.
    About 1,000 cycles into the gap INPUT_TIMEOUT is written to 500, below the count reached, which
    ends job 0's input at once: the last RE is zero-filled with flag bit 5. The gap ends 300 cycles
    after the write, so job 1 takes its first beat well before its own count reaches 500. A gap of
    800 cycles then cuts job 1, because its count runs under the new value, and job 2 waits behind
    it for the beats of job 1 that come later."""
    result = new_case(name, "ci", input_timeout=3000)
    rng = rng_of(name)
    epoch = two_uplink_epoch(rng)
    epoch.add(uplink_small(rng, 2, first_bundle=10), rng)
    first = epoch.jobs[0]
    cut = 2 * first.re_count - 2
    second_cut = 2 * first.re_count + 5
    epoch.timeouts = {"rx": [cut, second_cut]}
    epoch.pauses = [("rx", cut, 1300, -1), ("rx", second_cut, 800, -1)]
    epoch.timeout_writes = [("rx", cut, 1000, -1, 500)]
    result.epochs.append(epoch)
    return result


@case()
def timeout_zeroed_mid_count(name):
    """INPUT_TIMEOUT 1,000, and job 0's received vectors held for 2,200 cycles inside RE 4.
    INPUT_TIMEOUT is written to 0 about 800 cycles into the gap and back to 1,000 about 1,500
    cycles into it. The count stays at zero while the timeout is off and starts afresh at the
    second write, so it is 700 when the gap ends and job 0 is not cut. A count held at 800 over
    the off time would cut it 200 cycles after the second write, and a count that ran on would
    cut it at once. A gap of 1,300 cycles inside job 1 is then cut, and job 2 waits behind it."""
    result = new_case(name, "ci", input_timeout=1000)
    rng = rng_of(name)
    epoch = two_uplink_epoch(rng)
    epoch.add(uplink_small(rng, 2, first_bundle=10), rng)
    epoch.timeouts = {"rx": [25]}
    epoch.pauses = [("rx", 9, 2200, -1), ("rx", 25, 1300, -1)]
    epoch.timeout_writes = [("rx", 9, 800, -1, 0), ("rx", 9, 1500, -1, 1000)]
    result.epochs.append(epoch)
    return result


def timeout_reset_case(name, delay, cut):
    """Uplink job 0 and downlink job 1 at INPUT_TIMEOUT 600, with job 0's received vectors held
    after the first beat of RE 4, and the reset `delay` cycles after that beat. Without a cut, job
    1's first layer symbol is held too, so both streams have a count running at the reset. After
    the reset the APB write and the new jobs' beats come in the first cycle, and gaps of 500
    cycles inside an RE, inside a column and before job 1's first layer symbol must not be cut."""
    result = new_case(name, "ci", input_timeout=TIMEOUT, first_cycle=1, irq_read_before_reset=1)
    rng = rng_of(name)
    before = Epoch()
    before.add(uplink_small(rng, 0), rng)
    before.add(downlink_small(rng, 1), rng)
    before.pauses = [("rx", 9, 20 * TIMEOUT, -1)]
    if cut:
        before.timeouts = {"rx": [9]}
    else:
        before.pauses.append(("sym", 0, 20 * TIMEOUT, 1))
    after = Epoch(kind="reset", at=("in", STREAM_INDEX["rx"], 0, 9, delay))
    after.add(uplink_small(rng, 0), rng)
    after.add(downlink_small(rng, 1), rng)
    gap = TIMEOUT - 100
    after.pauses = [("rx", 9, gap, -1), ("chan", 3, gap, -1), ("sym", 0, gap, 1)]
    result.epochs += [before, after]
    return result


@case()
def timeout_reset_mid_count(name):
    """The reset comes 400 cycles into the gap, before either count reaches 600"""
    return timeout_reset_case(name, 400, False)


@case()
def timeout_reset_after_cut(name):
    """The reset comes about 20 cycles after the timeout ended job 0's input. IRQ_STATUS is read
    just before the reset and must show INPUT_TIMEOUT."""
    return timeout_reset_case(name, TIMEOUT + 20, True)


@case()
def timeout_abort_leftover(name):
    """Jobs 0 and 1 have 320 and 560 received-vector beats, and the abort comes 100 cycles after job
    0's 20th beat, with the rest held at the source. The 860 left-over beats, job 1's start beat
    among them, are released 20 cycles after job 2's descriptor read and dropped one a cycle ahead
    of job 2's beats. Job 2 could take a beat in each of those cycles, so they count toward its
    timeout: INPUT_TIMEOUT 600 zero-fills job 2 with flag bit 5 about 280 cycles before the drop
    ends and cancels tag 2 on the stream. Job 3 then waits behind it and drops the rest, and job
    2's beats, its start beat included, are dropped uncounted. Job 1's start beat, of a tag the
    abort cancelled, counts no tag error either, so job 3 runs whole with none."""
    result = new_case(name, "ci", input_timeout=TIMEOUT, rx_gap=0)
    rng = rng_of(name)
    before = Epoch()
    before.add(uplink(rng, 0, layers=2, iterations=1, bundle_size=10, bundle_count=4, symbols=4), rng)
    before.add(uplink(rng, 1, layers=1, iterations=1, bundle_size=10, bundle_count=4, symbols=7, first_bundle=4),
               rng)
    kept = 20
    before.pauses = [("rx", kept, 100 * TIMEOUT, -1)]
    after = Epoch(kind="abort", at=("in", STREAM_INDEX["rx"], 0, kept, 100))
    after.add(uplink_small(rng, 2, first_bundle=0), rng)
    after.add(uplink_small(rng, 3, first_bundle=8), rng)
    leftover = len(before.beats["rx"]) - kept
    after.pauses = [("rx", -leftover, 20, 0)]
    after.timeouts = {"rx": [0]}
    after.ended = [("rx", 0, job_beats(after, "rx", 2))]
    result.epochs += [before, after]
    return result


def cancelled_timeout_case(name, rejected_res, before, after):
    """Uplink job 0, a rejected descriptor 1 (K = 0) whose received vectors are sent, and jobs 2
    and 3 fetched after RESTART. The rejected job's beats wait until `before` cycles after job 2's
    descriptor read and are dropped one a cycle while job 2 waits for its first beat, which comes
    `after` cycles behind them. Job 2 is cut by the timeout before that beat, which cancels tag 2
    on the stream, so job 2's beats are dropped uncounted and job 3 counts no tag error."""
    result = new_case(name, "ci", input_timeout=TIMEOUT, rx_gap=0, irq_recheck=1)
    rng = rng_of(name)
    epoch = Epoch()
    first = uplink_small(rng, 0)
    epoch.add(first, rng)
    rejected = uplink(rng, 1, layers=1, iterations=1, bundle_size=5, bundle_count=rejected_res // 40, symbols=8,
                      first_bundle=4, raw_iterations=0)
    epoch.add(rejected, rng)
    epoch.add(uplink_small(rng, 2, first_bundle=6), rng)
    epoch.add(uplink_small(rng, 3, first_bundle=10), rng)
    start = 2 * first.re_count
    resume = start + 2 * rejected.re_count
    epoch.pauses = [("rx", start, before, 2)]
    if after > 0:
        epoch.pauses.append(("rx", resume, after, -1))
    epoch.timeouts = {"rx": [resume]}
    epoch.ended = [("rx", resume, job_beats(epoch, "rx", 2))]
    result.epochs.append(epoch)
    return result


@case()
def timeout_cancelled_leftover(name):
    """The rejected job's 800 beats come 20 cycles after job 2's descriptor read and job 2's own
    beats right behind them. The drop counts toward job 2's timeout, which cuts it about 220
    cycles before the drop ends."""
    return cancelled_timeout_case(name, 400, 20, 0)


@case()
def timeout_cancelled_count_held(name):
    """400 idle cycles before the rejected job's 80 beats and 400 after them. The drop neither
    holds nor restarts the count, which reaches 600 about 120 cycles into the second gap."""
    return cancelled_timeout_case(name, 40, 400, 400)


# Left-over input of an ended job. The ended job has index 0, jobs of the other direction fill
# the rest of the ring, and the next job of the ended job's direction has index 0 again, so it
# takes the ended job's tag back. Its descriptor is posted only once the ended job's first beat
# on its data stream has been on offer for LEFTOVER_HOLD cycles, and its own beats are sent
# LEFTOVER_AFTER cycles after its descriptor read, as the interface specification asks of
# software under Cancelled tags.
LEFTOVER_HOLD = 300
LEFTOVER_AFTER = 20


def leftover_down(rng, index, bundle=0, **fields):
    return downlink(rng, index, layers=2, iterations=3, antennas=16, bundle_size=2, bundle_count=1, symbols=2,
                    first_bundle=144 + bundle, **fields)


def leftover_up(rng, index, bundle=0, **fields):
    return uplink(rng, index, layers=2, iterations=2, antennas=16, bundle_size=2, bundle_count=1, symbols=2,
                  first_bundle=bundle, **fields)


def leftover_case(name, kind, ended_maker, between_maker, ring):
    """kind is abort, reject or timeout"""
    result = new_case(name, "ci", desc_size=ring)
    rng = rng_of(name)
    ended = ended_maker(rng, 0, **({"raw_iterations": 0} if kind == "reject" else {}))
    between = [between_maker(rng, index, bundle=index) for index in range(1, ring)]
    again = ended_maker(rng, 0, bundle=ring)
    data = "rx" if ended.uplink else "sym"
    if kind == "abort":
        aborted = Epoch()
        aborted.add(ended, rng, send=False)
        result.epochs.append(aborted)
        epoch = Epoch(kind="abort", at=("cycle", 0, 0, 0, 200))
        epoch.add_beats(ended, rng)
    else:
        epoch = Epoch()
        epoch.add(ended, rng)
    ended_beats = {stream: len(epoch.beats[stream]) for stream in ("chan", data)}
    for job in between:
        epoch.add(job, rng)
    own = {stream: len(epoch.beats[stream]) for stream in ("chan", data)}
    epoch.add(again, rng)
    reference = len(epoch.jobs) - 1
    epoch.pauses = [(stream, position, LEFTOVER_AFTER, reference) for stream, position in own.items()]
    if kind == "reject":
        epoch.pauses += [("chan", 0, 100, 0), (data, 0, 100, 0)]
    if kind == "timeout":
        epoch.pauses.append((data, 0, 500, 0))
        epoch.timeouts = {data: [0]}
        epoch.timeout_writes = [(data, 0, 30, 0, 100), (data, 0, 400, 0, 0)]
        epoch.ended = [(data, 0, ended_beats[data])]
    else:
        epoch.ended = [(stream, 0, count) for stream, count in ended_beats.items()]
    result.knobs.update(late_desc=reference, late_desc_epoch=1 if kind == "abort" else 0,
                        late_desc_stream=STREAM_INDEX[data], late_desc_beat=0, late_desc_delay=LEFTOVER_HOLD)
    result.epochs.append(epoch)
    return result


@case()
def tag_leftover_abort(name):
    """DESC_SIZE 2. Downlink job 0 is aborted before any of its input arrives, and its channel and
    layer symbols come after ABORT_DONE, where they are dropped as beats of a cancelled tag. Uplink
    job 1 runs, then downlink job 0 again, computed from its own layer symbols."""
    return leftover_case(name, "abort", leftover_down, leftover_up, 2)


@case()
def tag_leftover_abort_ring4(name):
    """As tag_leftover_abort with DESC_SIZE 4 and three uplink jobs between"""
    return leftover_case(name, "abort", leftover_down, leftover_up, 4)


@case()
def tag_leftover_abort_up(name):
    """As tag_leftover_abort for an aborted uplink job whose received vectors come after
    ABORT_DONE, with a downlink job between"""
    return leftover_case(name, "abort", leftover_up, leftover_down, 2)


@case()
def tag_leftover_reject(name):
    """DESC_SIZE 2. Downlink descriptor 0 is rejected (K = 0) and its input comes 100 cycles after
    its read. DESC_CONS is moved to 1 and RESTART written, uplink job 1 runs, then a valid downlink
    job 0, computed from its own layer symbols."""
    return leftover_case(name, "reject", leftover_down, leftover_up, 2)


@case()
def tag_leftover_timeout(name):
    """DESC_SIZE 2. INPUT_TIMEOUT is written to 100 after downlink job 0 is accepted and back to 0
    later. Job 0's channel is sent and its layer symbols are held, so the timeout zero-fills it
    (flag bit 5) and cancels tag 0 on the layer-symbol stream. Its layer symbols then come and are
    dropped uncounted. Uplink job 1 runs, then downlink job 0 again, computed from its own layer
    symbols."""
    return leftover_case(name, "timeout", leftover_down, leftover_up, 2)


@case()
def tag_leftover_timeout_up(name):
    """As tag_leftover_timeout for uplink job 0, whose received vectors come after the timeout,
    with DESC_SIZE 4 and three downlink jobs between"""
    return leftover_case(name, "timeout", leftover_up, leftover_down, 4)


@case()
def ring_size_257(name):
    """DESC_SIZE writes of 257, 1, 513 and 65281 are refused with PSLVERR, before and after a legal
    size. A ring of 258 entries runs jobs 256, 257, 0 and 1, so tags 0 and 1 repeat across the
    wrap, with jobs 257 and 0 in flight together."""
    result = new_case(name, "ci", desc_size=258, desc_start=256, desc_size_refused=1)
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(uplink(rng, 256, layers=3, iterations=2, bundle_size=2, bundle_count=2, symbols=2), rng)
    epoch.add(downlink(rng, 257, layers=2, iterations=2, bundle_size=2, bundle_count=2, symbols=2), rng)
    epoch.add(uplink(rng, 0, layers=4, iterations=1, bundle_size=3, bundle_count=1, symbols=2, first_bundle=4),
              rng)
    epoch.add(downlink(rng, 1, layers=3, iterations=1, bundle_size=2, bundle_count=1, symbols=3,
                       first_bundle=150), rng)
    result.epochs.append(epoch)
    return result


@case()
def abort_full_ring(name):
    """Completion ring of two entries that software leaves full until ABORT_DONE: job 0's record is
    written, job 1 is complete with its record waiting for room, and job 2 is aborted after 20
    LLR beats. ABORT_DONE must come without room, then software drains the ring and the records of
    jobs 1 (status 0) and 2 (status 3) follow in that order."""
    result = new_case(name, "ci", cpl_size=2, cpl_hold=100, cpl_until_abort=1, complete_before_abort=2)
    rng = rng_of(name)
    before = Epoch()
    before.add(uplink(rng, 0, layers=2, iterations=1, bundle_size=2, bundle_count=1, symbols=1), rng)
    before.add(uplink(rng, 1, layers=3, iterations=1, bundle_size=2, bundle_count=1, symbols=1, first_bundle=1),
               rng)
    before.add(uplink(rng, 2, layers=8, iterations=3, bundle_size=12, bundle_count=2, symbols=4, first_bundle=2),
               rng)
    after = Epoch(kind="abort", at=("job_out", 2, 20, 0, 0))
    reuse_jobs(rng, after, before.jobs[2:], 3)
    result.epochs += [before, after]
    return result


@case()
def desc_read_error_last_beat(name):
    """SLVERR on the last of the eight beats of descriptor 1's read, every other beat OKAY"""
    return subordinate_case(name, read_error_index=1, axi_read_error_beat=7, stream_delay=300)


# Soak: random cases over the whole space of the interface specification, run by make soak rather
# than CI. Every case draws its own knobs, epochs, jobs and input damage from its name.

SOAK_CASES = 1000
SOAK_STRAY_TAG = 0xA5


def soak_pick(rng, choices, weights):
    weights = np.asarray(weights, dtype=float)
    return choices[int(rng.choice(len(choices), p=weights / weights.sum()))]


def soak_sizes(rng, room):
    """Descriptor sizes over their whole ranges, with the RE count of most jobs kept small"""
    re_limit = soak_pick(rng, [12, 48, 160, 480, 1200], [3, 4, 3, 2, 1])
    layers = soak_pick(rng, list(range(1, 17)), [3] + [1] * 14 + [3])
    bundle_size = int(rng.integers(1, 13))
    symbols = soak_pick(rng, list(range(1, 17)), [1 / s for s in range(1, 17)])
    bundle_count = soak_pick(rng, [1, 2, 3, 4, 6, 8, 12, 16, 24, 48, 96, 144, 288],
                             [6, 6, 5, 4, 3, 3, 2, 2, 1, 1, 1, 1, 1])
    bundle_count = min(bundle_count, room)
    while symbols * bundle_size * bundle_count > re_limit and bundle_count > 1:
        bundle_count = max(1, bundle_count // 2)
    while symbols * bundle_size * bundle_count > re_limit and symbols > 1:
        symbols -= 1
    return dict(layers=layers, iterations=int(rng.integers(1, 9)), antennas=int(rng.choice([16, 32, 64])),
                bundle_size=bundle_size, bundle_count=bundle_count, symbols=symbols)


def soak_channel(rng, job):
    """Rayleigh bundles, some with spread layer gains, zero columns, full-scale mantissas or a
    bundle exponent off its best value"""
    shape = soak_pick(rng, ["rayleigh", "gains", "zero", "full_scale", "offset"], [5, 2, 1, 1, 1])
    gains = 10 ** (rng.uniform(-20, 10, job.layers) / 20)
    for bundle in range(job.bundle_count):
        h = rayleigh(rng, job.antennas, job.layers)
        if shape == "gains":
            h = h * gains
        if shape == "zero" and job.layers > 1 and rng.integers(0, 2):
            h[:, int(rng.integers(0, job.layers))] = 0
        if shape == "full_scale":
            largest = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
            mantissas = np.round(h.real / largest * 32767) + 1j * np.round(h.imag / largest * 32767)
            if rng.integers(0, 2):
                mantissas[int(rng.integers(0, job.antennas)), int(rng.integers(0, job.layers))] = -32768 - 32768j
            set_channel(job, rng, bundle, None, exponent=int(rng.integers(-4, 3)), mantissas=mantissas)
        elif shape == "offset":
            set_channel(job, rng, bundle, h, channel_exponent(h) + int(rng.integers(-2, 3)))
        else:
            set_channel(job, rng, bundle, h)


def soak_uplink(rng, index, mode, first_bundle, sizes):
    if rng.integers(0, 10) < 7:
        scales = rng.integers(8, 64, MAX_LAYERS)
    else:
        scales = rng.integers(0, 256, MAX_LAYERS)
    job = Job(index=index, mode=mode, noise=10 ** (-rng.uniform(-5, 30) / 10), first_bundle=first_bundle,
              modulation=[int(m) for m in rng.integers(0, 4, MAX_LAYERS)], llr_scale=[int(s) for s in scales],
              out_symbols=int(rng.integers(0, 4) == 0), **sizes)
    soak_channel(rng, job)

    # Block exponents that follow the signal, change by a pattern, or sit below e_ref's alignment
    exponents = soak_pick(rng, ["block", "pattern", "low_ref"], [6, 2, 2])
    if exponents == "pattern":
        pattern = [int(e) for e in rng.integers(-3, 4, int(rng.integers(1, 5)))]
        fill_uplink_data(job, rng, exponent_pattern=pattern)
    else:
        fill_uplink_data(job, rng)
    if exponents == "low_ref":
        job.e_ref -= int(rng.integers(1, 5))
    return job


def soak_downlink(rng, index, first_bundle, sizes):
    amp_target = int(rng.integers(256, 4096)) if rng.integers(0, 4) else int(rng.integers(1, 65536))
    job = Job(index=index, mode=MODE_DOWNLINK, noise=10 ** rng.uniform(-3, 0), first_bundle=first_bundle,
              modulation=[int(m) for m in rng.integers(0, 4, MAX_LAYERS)], amp_target=amp_target, **sizes)
    soak_channel(rng, job)
    fill_downlink_data(job, rng)

    # Now and then full-scale random layer symbols instead of unit-power constellation points
    if rng.integers(0, 10) == 0:
        for rows in job.sym:
            for words in rows:
                words[: job.layers] = (rng.integers(-32768, 32768, job.layers)
                                       + 1j * rng.integers(-32768, 32768, job.layers))
    return job


def soak_out_beats(job):
    if not job.uplink:
        per_re = 2
    elif job.out_symbols:
        per_re = 1 if job.layers <= 8 else 2
    else:
        per_re = max(1, -(-2 * sum(AXIS_BITS[m] for m in job.modulation[: job.layers]) // 64))
    return per_re * job.re_count


def soak_in_beats(job, stream):
    if stream == "chan":
        return 2 * job.layers * job.bundle_count
    return 2 * job.re_count if stream == "rx" else job.re_count


def soak_cycles(job, knobs):
    """Rough length of a job at the case's stream gaps and backpressure"""
    stream = "rx" if job.uplink else "sym"
    gap = knobs[f"{stream}_gap"] / 100
    stall = knobs["llr_bp" if job.uplink else "pre_bp"] / 100
    return int(max(job.re_count * job.layers * job.iterations / 8,
                   soak_in_beats(job, stream) / (1 - gap),
                   soak_in_beats(job, "chan") / (1 - knobs["chan_gap"] / 100),
                   soak_out_beats(job) / (1 - stall))) + 300


MALFORMED = [
    dict(raw_mode=3), dict(raw_layers=0), dict(raw_layers=17), dict(raw_iterations=0), dict(raw_iterations=9),
    dict(raw_antennas=48), dict(raw_bundle_size=0), dict(raw_bundle_size=13), dict(raw_symbols=0),
    dict(raw_symbols=17), dict(reg=(0, 0)),
]


def malformed(job):
    return any(getattr(job, key) is not None for key in
               ("raw_mode", "raw_layers", "raw_iterations", "raw_antennas", "raw_bundle_size", "raw_symbols")) or (
        job.reg is not None and job.reg[0] == 0 and job.mode != MODE_BOX)


def soak_damage(rng, epoch, stream, start, end, later_reader, strays):
    """One framing or tag error on a job's beats of a stream, positions start to end. A start beat
    inside the job is placed only where a later job of the epoch reads the stream, because the
    cut job's next job must take the held beat."""
    beats = epoch.beats[stream]
    kinds = ["early", "late"] + (["stray_before"] if strays else [])
    kinds += ["stray_inside"] if strays and later_reader and end - start > 1 else []
    kind = str(rng.choice(kinds))
    if kind == "early":
        candidates = [n for n in range(start, end) if not beats[n].last]
        if candidates:
            early_tlast(int(rng.choice(candidates)))(epoch, stream, [], rng)
    elif kind == "late":
        ends = [n for n in range(start, end) if beats[n].last]
        late_tlast(int(rng.choice(ends)), int(rng.integers(1, 4)))(epoch, stream, [], rng)
    elif kind == "stray_before":
        stray_start(start, SOAK_STRAY_TAG)(epoch, stream, [], rng)
    else:
        stray_start(int(rng.integers(start + 1, end)), SOAK_STRAY_TAG)(epoch, stream, [], rng)


def soak_trigger(rng, jobs, knobs):
    """Port event for an abort of an epoch of one or two jobs. A job whose descriptor is still
    unread at the abort runs in the next epoch."""
    length = sum(soak_cycles(job, knobs) for job in jobs)
    last = jobs[-1]
    event = soak_pick(rng, ["cycle", "job_out", "in", "record", "idle"], [4, 3, 3, 1, 1])
    # An output beat anywhere in the job, its last one included, so that a job completes just
    # ahead of the abort and its status-0 record may follow ABORT_DONE
    if event == "job_out":
        job = jobs[int(rng.integers(0, len(jobs)))]
        beats = soak_out_beats(job)
        if beats >= 16 or (job is not last and beats > 1):
            position = beats - int(rng.integers(0, 3)) if rng.integers(0, 4) == 0 else int(rng.integers(1, beats + 1))
            return ("job_out", job.index, max(1, position), 0, int(rng.integers(0, 4))), None
    if event == "in":
        stream = str(rng.choice(["chan", "rx" if last.uplink else "sym"]))
        beats = soak_in_beats(last, stream)
        if beats > 3:
            position = int(rng.integers(1, beats // 2 + 1))
            return ("in", STREAM_INDEX[stream], last.index, position, int(rng.integers(0, 11))), (last, stream)
    if event == "record" and len(jobs) == 2:
        return ("record", 1, 0, 0, int(rng.integers(0, 3))), None
    if event == "idle":
        return ("idle", 0, 0, 0, int(rng.integers(0, 100))), None
    return ("cycle", 0, 0, 0, int(rng.integers(200, max(300, length)))), None


def soak_knobs(rng, epochs, aborts, errors_allowed):
    knobs = dict(
        rx_gap=soak_pick(rng, [0, 5, 20, 50, 80], [3, 3, 2, 1, 1]),
        chan_gap=soak_pick(rng, [0, 5, 20, 50, 80], [3, 3, 2, 1, 1]),
        sym_gap=soak_pick(rng, [0, 5, 20, 50, 80], [3, 3, 2, 1, 1]),
        llr_bp=soak_pick(rng, [0, 10, 30, 60, 85, 95], [3, 3, 2, 1, 1, 1]),
        pre_bp=soak_pick(rng, [0, 10, 30, 60, 85, 95], [3, 3, 2, 1, 1, 1]),
        axi_latency=int(rng.integers(1, 41)),
    )

    # Rings close to their wrap. Records written during an abort are consumed only after
    # ABORT_DONE, and the testbench wants every aborted record before ABORT_DONE. At most four
    # are then unconsumed (the two job slots' records around the abort, and two more from a
    # poll's 64 cycles before it), so six entries keep room for them and still let the ring wrap.
    if aborts:
        knobs["desc_size"] = int(rng.integers(8, 17)) if rng.integers(0, 3) else 64
        knobs["cpl_size"] = int(rng.integers(6, 12)) if rng.integers(0, 3) else 64
    else:
        knobs["desc_size"] = int(rng.integers(2, 9)) if rng.integers(0, 3) else 64
        knobs["cpl_size"] = int(rng.integers(2, 9)) if rng.integers(0, 3) else 64
        if rng.integers(0, 10) == 0:
            knobs["cpl_hold"] = int(rng.integers(100, 1000))

    if rng.integers(0, 5) == 0:
        knobs["irq_poll"] = 1

    # Descriptor ring that starts a few entries short of the 16-bit wrap after every reset. The
    # completion ring always restarts at 0, because CPL_PROD is read-only.
    if rng.integers(0, 6) == 0:
        knobs["desc_size"] = soak_pick(rng, [65535, 65534, 65280], [3, 1, 1])
        knobs["desc_start"] = knobs["desc_size"] - int(rng.integers(1, 4))
        if rng.integers(0, 3) == 0:
            knobs["cpl_size"] = 65535
    if rng.integers(0, 10) == 0:
        knobs["stream_delay"] = int(rng.integers(100, 1500))
    elif rng.integers(0, 9) == 0:
        knobs["rx_after_job_chan"] = 1
    if rng.integers(0, 10) == 0:
        knobs["llr_hold"] = int(rng.integers(500, 6000))
    if rng.integers(0, 7) == 0:
        knobs["first_cycle"] = 1
    if aborts and rng.integers(0, 7) == 0:
        knobs["abort_first_cycle"] = 1
    if aborts and rng.integers(0, 10) == 0:
        knobs["abort_again"] = int(rng.integers(1, 20))
    if errors_allowed and rng.integers(0, 5) == 0:
        knobs["irq_recheck"] = 1
    split = soak_pick(rng, [144, int(rng.integers(16, 273)), 288], [7, 3, 1])
    if split != 144:
        knobs["split"] = split
    return knobs


def soak_case(name):
    rng = rng_of(name)

    # Epochs and what ends each one
    epoch_count = soak_pick(rng, [1, 2, 3, 4], [4, 3, 2, 1])
    kinds = ["start"] + [soak_pick(rng, ["abort", "reset", "abort_reset"], [6, 3, 1]) for _ in range(epoch_count - 1)]
    aborts = any(kind != "reset" for kind in kinds[1:])
    errors_allowed = not aborts and rng.integers(0, 3) == 0
    knobs = soak_knobs(rng, epoch_count, aborts, errors_allowed)

    # The memory's behaviour has a seed of its own, so that the draws below are as before
    knobs.update(axi_subordinate_knobs(rng_of(name + "/axi")))
    if epoch_count == 1 and errors_allowed and rng.integers(0, 4) == 0:
        knobs["read_error_index" if rng.integers(0, 2) else "write_error_record"] = 0  # placed below

    # More record write errors, often with the next descriptor rejected behind the failed record
    # and with polled interrupts. The RESTART for the write error then clears the rejection's
    # halt, so the descriptor is read and rejected again, and two ERRORs can fall in one poll.
    # These draws have a seed of their own, so cases that take none keep their stimulus.
    pairing = rng_of(name + "/pair")
    pair_rejection = False
    if epoch_count == 1 and errors_allowed and "read_error_index" not in knobs:
        if "write_error_record" not in knobs and pairing.integers(0, 4) == 0:
            knobs["write_error_record"] = 0
        if "write_error_record" in knobs and pairing.integers(0, 4) != 0:
            pair_rejection = True
            if pairing.integers(0, 2) == 0:
                knobs["irq_poll"] = 1
    result = new_case(name, "soak", **knobs)
    desc_size = knobs["desc_size"]
    split = knobs.get("split", 144)
    areas = {True: [0, min(split, 288)], False: [min(split, 288), 288]}

    # Random bit-order table, written at start or, without aborts, between a case's first two jobs
    if rng.integers(0, 4) == 0:
        table = canonical_bit_order()
        for modulation in range(4):
            table[modulation] = [(int(rng.integers(0, 2)), int(rng.integers(0, 8)), int(rng.integers(0, 2)))
                                 for _ in range(8)]
        result.bit_order = table
        if not aborts and not errors_allowed and rng.integers(0, 3) == 0:
            result.knobs["bit_order_from"] = 1

    ring_start = knobs.get("desc_start", 0)
    position = ring_start
    dirty = set()
    last_bundle = {True: None, False: None}
    pending_at = None
    for e, kind in enumerate(kinds):
        next_kind = kinds[e + 1] if e + 1 < len(kinds) else None
        before_abort = next_kind in ("abort", "abort_reset")
        if kind in ("reset", "abort_reset"):
            position = ring_start
            dirty = set()
        epoch = Epoch(kind=kind, at=pending_at)
        if kind == "abort_reset":
            epoch.reset_after = int(rng.integers(1, 300))
        if e > 0 and rng.integers(0, 8) == 0:
            epoch.llr_hold = int(rng.integers(200, 6000))
        count = int(rng.integers(1, 3)) if before_abort else soak_pick(rng, [1, 2, 3, 4, 5, 6], [2, 3, 3, 2, 1, 1])
        if kind == "abort" and "abort_first_cycle" in knobs:
            count = min(count, desc_size - 1)

        # Tags of jobs that an abort may have cut are not used again before a reset, because
        # their beats may still wait at the ports. A descriptor that will be rejected keeps a
        # tag of its own within the epoch.
        malformed_allowed = errors_allowed and not before_abort and count < desc_size
        starts = []
        damaged = []
        for n in range(count):
            if position in dirty:
                break
            uplink_job = bool(rng.integers(0, 10) < 7) or areas[False][1] == areas[False][0]
            low, high = areas[uplink_job]
            sizes = soak_sizes(rng, high - low)
            place = soak_pick(rng, ["same", "any", "top"], [2, 5, 1])
            previous = last_bundle[uplink_job]
            if place == "same" and previous is not None and previous + sizes["bundle_count"] <= high:
                first = previous
            elif place == "top":
                first = high - sizes["bundle_count"]
            else:
                first = int(rng.integers(low, high - sizes["bundle_count"] + 1))
            last_bundle[uplink_job] = first
            if uplink_job:
                mode = MODE_BOX if rng.integers(0, 7) < 3 else MODE_MMSE
                job = soak_uplink(rng, position, mode, first, sizes)
            else:
                job = soak_downlink(rng, position, first, sizes)
            if malformed_allowed and rng.integers(0, 12) == 0:
                fields = MALFORMED[int(rng.integers(0, len(MALFORMED)))]
                if "reg" not in fields or job.mode != MODE_BOX:
                    for key, value in fields.items():
                        setattr(job, key, value)
            starts.append({stream: len(epoch.beats[stream]) for stream in epoch.beats})
            epoch.add(job, rng, send=not malformed(job) or bool(rng.integers(0, 2)))
            if not malformed(job) and rng.integers(0, 6) == 0:
                damaged.append(n)
            if before_abort:
                dirty.add(position)
            position = (position + 1) % desc_size
        jobs = epoch.jobs
        result.epochs.append(epoch)

        # Error injection of single-epoch cases at a random descriptor
        if "read_error_index" in result.knobs:
            result.knobs["read_error_index"] = jobs[int(rng.integers(0, len(jobs)))].index
        if "write_error_record" in result.knobs:
            result.knobs["write_error_record"] = int(rng.integers(0, len(jobs)))
            behind = result.knobs["write_error_record"] + 1
            if pair_rejection and behind < len(jobs) < desc_size and not malformed(jobs[behind]):
                fields = MALFORMED[int(pairing.integers(0, len(MALFORMED) - 1))]
                for key, value in fields.items():
                    setattr(jobs[behind], key, value)
                if behind in damaged:
                    damaged.remove(behind)

        # Abort or reset at a random point of this epoch, placed on the next one
        target = None
        pending_at = None
        if before_abort:
            pending_at, target = soak_trigger(rng, jobs, knobs)
        elif next_kind is not None:
            length = sum(soak_cycles(job, knobs) for job in jobs)
            pending_at = ("cycle", 0, 0, 0, int(rng.integers(0, length)))

        # Input damage, latest job first so that the earlier jobs' positions stay put
        for n in reversed(damaged):
            job = jobs[n]
            stream = str(rng.choice(["chan", "rx" if job.uplink else "sym"]))

            # Beats after a missing TLAST on the job's last column wait at the port for the next
            # job, so the job's received vectors, held until those beats are taken, could wait
            # for good
            if stream == "chan" and "rx_after_job_chan" in knobs:
                continue
            if target is not None and target[0] is job and target[1] == stream:
                continue
            end = starts[n + 1][stream] if n + 1 < len(jobs) else len(epoch.beats[stream])
            if end == starts[n][stream]:
                continue
            later = jobs[n + 1:]
            later_reader = bool(later) and not any(malformed(other) for other in later) and any(
                stream == "chan" or other.uplink == (stream == "rx") for other in later)

            # A foreign start beat still at its source when the abort comes is taken in the next
            # epoch, whose model does not hold it, and counted in that epoch's first job
            soak_damage(rng, epoch, stream, starts[n][stream], end, later_reader, next_kind != "abort")
    return result


for soak_number in range(SOAK_CASES):
    CASES[f"soak_{soak_number:03d}"] = ("soak", soak_case)


# Performance

import perf_cases  # noqa: E402

CASES.update(perf_cases.CASES)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for generated cases and the index")
    parser.add_argument("--committed", required=True, help="folder of the committed cases")
    parser.add_argument("--update-committed", action="store_true", help="rewrite the committed cases")
    parser.add_argument("--groups", nargs="*", default=["ci", "ci"], help="groups to write")
    parser.add_argument("--only", nargs="*", help="case names to write")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    os.makedirs(args.committed, exist_ok=True)
    index_lines = []
    for name, (group, function) in CASES.items():
        if name in COMMITTED:
            path = os.path.join(args.committed, name + ".txt")
            write = args.update_committed or not os.path.exists(path)
        else:
            path = os.path.join(args.out, name + ".txt")
            write = group in args.groups
        if args.only is not None:
            write = write and name in args.only
        if write:
            function(name).write(path)
        index_lines.append(f"{name} {group} {path}\n")
    with open(os.path.join(args.out, "index.txt"), "w") as out:
        out.writelines(index_lines)


if __name__ == "__main__":
    main()
