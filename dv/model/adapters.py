# CUT adapters for the model

import numpy as np

from . import cut_sim

# Domains of the reference CUT's test point enables: chirp, receive and CPU blocks
REF_TP_CTRL_DOMAIN = [0] * 4 + [1] * 4 + [2] * 8
REF_TP_OBS_DOMAIN = [0] * 3 + [1] * 4 + [2] * 9


def domain_chain_len(chain_lengths, chain_domains, num_domains):
    """L_d as the longest chain of each domain, 2 for a domain without chains."""
    lengths = [2] * num_domains
    for length, domain in zip(chain_lengths, chain_domains):
        lengths[domain] = max(lengths[domain], int(length))
    return lengths


class SweepCutAdapter:
    """Presents cut_sim.SweepCutModel through the model's capture call.

    x_src is what the X cell captures: None for X, an int, or one int per pattern. The
    sweep CUT has no observe points, so tp_obs is dropped.
    """

    def __init__(self, sweep_model, x_src=None):
        self.sweep = sweep_model
        self.x_src = x_src

    def model_params(self):
        domains = [int(v) for v in self.sweep.chain_domains]
        return {"chain_lengths": [int(v) for v in self.sweep.chain_lengths],
                "chain_domains": domains, "CHAIN_DOMAIN": domains}

    def capture(self, states, slots, tp_ctrl, tp_obs, domain=None):
        return np.asarray(self.sweep.capture(states, slots, tp_ctrl, self.x_src, domain),
                          dtype=np.uint8)


class CutSimAdapter:
    """Presents a kyupy netlist simulation (cut_sim.CutSim) through the model's capture call."""

    def __init__(self, sim, x_src=None):
        self.sim = sim
        self.x_src = x_src

    def model_params(self):
        domains = [int(v) for v in self.sim.chain_domains]
        return {"chain_lengths": [int(v) for v in self.sim.chain_lengths],
                "chain_domains": domains, "CHAIN_DOMAIN": domains}

    def capture(self, states, slots, tp_ctrl, tp_obs, domain=None):
        result = self.sim.capture(states, slots, tp_ctrl, tp_obs, self.x_src, domain)
        return np.asarray(result, dtype=np.uint8)


class RefCutAdapter(CutSimAdapter):
    """The reference CUT netlist, with its X cells taken from its map."""

    def __init__(self, sim=None, x_src=None, batch=8192, jit=False):
        super().__init__(sim if sim is not None else cut_sim.RefCutSim(batch, jit), x_src)

    def model_params(self):
        ref_map = self.sim.map
        params = super().model_params()
        params.update(NUM_CHAINS=ref_map["num_chains"], MAX_CHAIN_LEN=ref_map["max_chain_len"],
                      NUM_DOMAINS=ref_map["num_domains"], NUM_TP_CTRL=ref_map["num_tp_ctrl"],
                      NUM_TP_OBS=ref_map["num_tp_obs"], TP_CTRL_DOMAIN=REF_TP_CTRL_DOMAIN,
                      TP_OBS_DOMAIN=REF_TP_OBS_DOMAIN,
                      DOMAIN_CHAIN_LEN=domain_chain_len(ref_map["chain_lengths"],
                                                        ref_map["chain_domains"],
                                                        ref_map["num_domains"]))
        return params

    def x_chains(self):
        return [chain for chain, cells in enumerate(self.sim.map["x_cells"]) if cells]

    def static_mask(self):
        return sum(1 << chain for chain in self.x_chains())
