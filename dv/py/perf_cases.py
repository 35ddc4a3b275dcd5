"""Performance cases of the Ladoga-MIMO top level"""

from ldg_stim import Case, Epoch, Job, fill_rayleigh, fill_uplink_data, rng_of, seed_of

BUNDLE_SIZES = (1, 2, 4, 6, 8, 12)
BUNDLES = 96
SYMBOLS = 14
SLOTS = 3

# Same order and values as the other top-level cases, so the one-slot cases keep their stimulus
KNOBS = {"rx_gap": 0, "chan_gap": 0, "sym_gap": 10, "llr_bp": 0, "pre_bp": 10, "axi_latency": 2}

CASES = {}


def new_case(name, **knobs):
    merged = dict(KNOBS)
    merged["seed"] = seed_of(name) & 0x7FFFFFFF
    merged.update(knobs)
    return Case(name=name, group="perf", knobs=merged)


def slot_job(rng, index, bundle_size, first_bundle):
    job = Job(index=index, layers=8, iterations=3, antennas=64, bundle_size=bundle_size, bundle_count=BUNDLES,
              symbols=SYMBOLS, first_bundle=first_bundle, noise=10 ** (-15.0 / 10))
    fill_rayleigh(job, rng)
    fill_uplink_data(job, rng)
    return job


def preloaded_case(name, bundle_size):
    """One slot whose received vectors wait until its whole channel is written"""
    result = new_case(name, rx_after_chan=1, perf=1, perf_check=int(bundle_size == 12))
    rng = rng_of(name)
    epoch = Epoch()
    epoch.add(slot_job(rng, 0, bundle_size, 0), rng)
    result.epochs.append(epoch)
    return result


def streamed_case(name, bundle_size, disjoint):
    """Three slots back to back, each slot's channel streaming in while the slot before runs"""
    # Shared slots all read bundles 0 to 95, so every channel write waits for the release after the
    # previous slot's last symbol. Disjoint slots need the whole buffer as uplink.
    result = new_case(name, perf=1, split=288) if disjoint else new_case(name, perf=1)
    rng = rng_of(name)
    epoch = Epoch()
    for slot in range(SLOTS):
        epoch.add(slot_job(rng, slot, bundle_size, BUNDLES * slot if disjoint else 0), rng)
    result.epochs.append(epoch)
    return result


def register(name, function):
    function.__name__ = name
    CASES[name] = ("perf", function)


for size in BUNDLE_SIZES:
    register(f"perf_bundle_{size}", lambda name, size=size: preloaded_case(name, size))
for size in BUNDLE_SIZES:
    register(f"perf_slots_shared_{size}", lambda name, size=size: streamed_case(name, size, False))
for size in BUNDLE_SIZES:
    register(f"perf_slots_disjoint_{size}", lambda name, size=size: streamed_case(name, size, True))
