import math
from dataclasses import dataclass

import numpy as np

ADAPTED = ("q", "k", "v", "o", "1", "2")
NORMS = ("gamma1", "beta1", "gamma2", "beta2")


@dataclass(frozen=True)
class LayerConfig:
    """Sizes and options of one pre-LN decoder layer.

    The reference workload is LayerConfig(tokens=128, width=256), with 4
    heads of 64, a feed-forward 1,024 wide and rank-16 adapters.

    last_row selects the target of the last token, which has no next input
    row: "exclude" leaves it out of the loss, "zero" compares it with zero.
    gelu selects "tanh" (the tanh approximation) or "erf" (the exact form).
    """

    tokens: int
    width: int
    heads: int = 4
    head_dim: int = 64
    ff_width: int = 0  # 0 means 4 * width
    rank: int = 16
    eps: float = 1e-5
    gelu: str = "tanh"
    last_row: str = "exclude"

    @property
    def ff(self):
        return self.ff_width or 4 * self.width

    @property
    def inner(self):
        return self.heads * self.head_dim

    def shapes(self):
        """Input and output width of each adapted weight."""
        return {
            "q": (self.width, self.inner),
            "k": (self.width, self.inner),
            "v": (self.width, self.inner),
            "o": (self.inner, self.width),
            "1": (self.width, self.ff),
            "2": (self.ff, self.width),
        }


def trainable_names():
    names = []
    for name in ADAPTED:
        names += ["A" + name, "B" + name]
    return names + list(NORMS)


def init_params(config, rng, adapter_std=0.05, weight_std=None):
    """Random float64 parameters. Frozen weights are W<name>, adapters
    A<name> (in x rank) and B<name> (rank x out), so W_eff = W + A @ B."""
    params = {}
    for name, (fan_in, fan_out) in config.shapes().items():
        std = weight_std if weight_std is not None else 1.0 / np.sqrt(fan_in)
        params["W" + name] = rng.normal(0.0, std, (fan_in, fan_out))
        params["A" + name] = rng.normal(0.0, adapter_std, (fan_in, config.rank))
        params["B" + name] = rng.normal(0.0, adapter_std, (config.rank, fan_out))
    for index in ("1", "2"):
        params["gamma" + index] = 1.0 + rng.normal(0.0, 0.1, config.width)
        params["beta" + index] = rng.normal(0.0, 0.1, config.width)
    return params


def effective_weight(params, name):
    return params["W" + name] + params["A" + name] @ params["B" + name]


# TARGET AND LOSS
def next_vector_target(x, last_row="exclude"):
    """Target row t is input row t + 1. Returns the target and the mask of
    rows that count in the loss."""
    target = np.zeros_like(x)
    target[:-1] = x[1:]
    mask = np.ones(x.shape[0], dtype=bool)
    if last_row == "exclude":
        mask[-1] = False
    elif last_row != "zero":
        raise ValueError(f"unknown last_row {last_row!r}")
    return target, mask


# ELEMENTWISE FUNCTIONS
def gelu(x, form="tanh"):
    """GELU value and derivative.

    "tanh" is 0.5 x (1 + tanh(sqrt(2/pi) (x + 0.044715 x^3))).
    "erf" is 0.5 x (1 + erf(x / sqrt(2))), the exact form.
    """
    if form == "tanh":
        c = np.sqrt(2.0 / np.pi)
        inner = c * (x + 0.044715 * x**3)
        t = np.tanh(inner)
        value = 0.5 * x * (1.0 + t)
        slope = 0.5 * (1.0 + t) + 0.5 * x * (1.0 - t * t) * c * (1.0 + 3 * 0.044715 * x * x)
        return value, slope
    if form == "erf":
        erf = np.vectorize(_erf, otypes=[np.float64])
        value = 0.5 * x * (1.0 + erf(x / np.sqrt(2.0)))
        slope = 0.5 * (1.0 + erf(x / np.sqrt(2.0))) + x * np.exp(-0.5 * x * x) / np.sqrt(2.0 * np.pi)
        return value, slope
    raise ValueError(f"unknown GELU form {form!r}")


def _erf(value):
    return math.erf(value)


# LAYERNORM
def layernorm_forward(x, gamma, beta, eps):
    """Row LayerNorm with the biased variance. Returns y, xhat and rstd."""
    mean = x.mean(axis=1, keepdims=True)
    centered = x - mean
    var = (centered * centered).mean(axis=1, keepdims=True)
    rstd = 1.0 / np.sqrt(var + eps)
    xhat = centered * rstd
    return gamma * xhat + beta, xhat, rstd


def layernorm_backward(dy, gamma, xhat, rstd):
    """Returns dx, dgamma and dbeta."""
    dxhat = dy * gamma
    mean_dxhat = dxhat.mean(axis=1, keepdims=True)
    mean_dxhat_xhat = (dxhat * xhat).mean(axis=1, keepdims=True)
    dx = rstd * (dxhat - mean_dxhat - xhat * mean_dxhat_xhat)
    return dx, (dy * xhat).sum(axis=0), dy.sum(axis=0)


# ATTENTION
def causal_softmax(scores):
    """Softmax over j <= i of each row i. Masked entries are exactly 0."""
    count = scores.shape[-1]
    allowed = np.tril(np.ones((count, count), dtype=bool))
    masked = np.where(allowed, scores, -np.inf)
    shifted = masked - masked.max(axis=-1, keepdims=True)
    weights = np.where(allowed, np.exp(shifted), 0.0)
    return weights / weights.sum(axis=-1, keepdims=True)


def split_heads(x, heads, head_dim):
    return x.reshape(x.shape[0], heads, head_dim).transpose(1, 0, 2)


def merge_heads(x):
    return x.transpose(1, 0, 2).reshape(x.shape[1], -1)


# FORWARD
def forward(params, x, config, target=None, mask=None):
    """Loss of one layer and the values that the backward pass needs.

    Without a target the next-vector target of x is used. The target is a
    constant of the loss, so no gradient flows into it.
    """
    if target is None:
        target, mask = next_vector_target(x, config.last_row)
    elif mask is None:
        mask = np.ones(x.shape[0], dtype=bool)
    cache = {"x": x, "target": target, "mask": mask}
    weights = {name: effective_weight(params, name) for name in ADAPTED}
    cache["weights"] = weights

    # attention block
    h1, xhat1, rstd1 = layernorm_forward(x, params["gamma1"], params["beta1"], config.eps)
    q = split_heads(h1 @ weights["q"], config.heads, config.head_dim)
    k = split_heads(h1 @ weights["k"], config.heads, config.head_dim)
    v = split_heads(h1 @ weights["v"], config.heads, config.head_dim)
    scale = 1.0 / np.sqrt(config.head_dim)
    attn = causal_softmax(q @ k.transpose(0, 2, 1) * scale)
    heads_out = merge_heads(attn @ v)
    x1 = x + heads_out @ weights["o"]
    cache.update(h1=h1, xhat1=xhat1, rstd1=rstd1, q=q, k=k, v=v, attn=attn, heads_out=heads_out, scale=scale)

    # feed-forward block
    h2, xhat2, rstd2 = layernorm_forward(x1, params["gamma2"], params["beta2"], config.eps)
    pre = h2 @ weights["1"]
    act, slope = gelu(pre, config.gelu)
    y = x1 + act @ weights["2"]
    cache.update(h2=h2, xhat2=xhat2, rstd2=rstd2, act=act, slope=slope, y=y)

    # loss, mean over the valid elements
    count = int(mask.sum()) * x.shape[1]
    diff = (y - target) * mask[:, None]
    cache["count"] = count
    cache["diff"] = diff
    return float((diff * diff).sum() / count), cache


# BACKWARD
def _adapter_grads(grads, params, name, dweight):
    grads["A" + name] = dweight @ params["B" + name].T
    grads["B" + name] = params["A" + name].T @ dweight


def backward(params, cache, config):
    """Gradients of the loss for every trainable tensor and the input x."""
    weights = cache["weights"]
    grads = {}
    dy = 2.0 * cache["diff"] / cache["count"]

    # feed-forward block
    _adapter_grads(grads, params, "2", cache["act"].T @ dy)
    dpre = (dy @ weights["2"].T) * cache["slope"]
    _adapter_grads(grads, params, "1", cache["h2"].T @ dpre)
    dh2 = dpre @ weights["1"].T
    dx1_norm, grads["gamma2"], grads["beta2"] = layernorm_backward(
        dh2, params["gamma2"], cache["xhat2"], cache["rstd2"]
    )
    dx1 = dy + dx1_norm

    # attention block
    _adapter_grads(grads, params, "o", cache["heads_out"].T @ dx1)
    dheads = split_heads(dx1 @ weights["o"].T, config.heads, config.head_dim)
    attn = cache["attn"]
    dattn = dheads @ cache["v"].transpose(0, 2, 1)
    dv = attn.transpose(0, 2, 1) @ dheads
    dscores = attn * (dattn - (attn * dattn).sum(axis=-1, keepdims=True)) * cache["scale"]
    dq = dscores @ cache["k"]
    dk = dscores.transpose(0, 2, 1) @ cache["q"]
    dh1 = np.zeros_like(cache["h1"])
    for name, dproj in (("q", dq), ("k", dk), ("v", dv)):
        dproj = merge_heads(dproj)
        _adapter_grads(grads, params, name, cache["h1"].T @ dproj)
        dh1 += dproj @ weights[name].T
    dx_norm, grads["gamma1"], grads["beta1"] = layernorm_backward(
        dh1, params["gamma1"], cache["xhat1"], cache["rstd1"]
    )
    grads["x"] = dx1 + dx_norm
    return grads


def loss_and_grads(params, x, config, target=None, mask=None):
    loss, cache = forward(params, x, config, target, mask)
    return loss, backward(params, cache, config)


# COMPARISON
def normalized_error(grads_hw, grads_ref, names=None):
    """||g_hw - g_ref||_2 / ||g_ref||_2 for each tensor. A reference of all
    zeros gives 0 when the other is also zero and infinity otherwise."""
    errors = {}
    for name in names if names is not None else grads_ref:
        hw = np.asarray(grads_hw[name], dtype=np.float64)
        ref = np.asarray(grads_ref[name], dtype=np.float64)
        if hw.shape != ref.shape:
            raise ValueError(f"{name}: shape {hw.shape} against {ref.shape}")
        ref_norm = np.linalg.norm(ref)
        diff_norm = np.linalg.norm(hw - ref)
        if ref_norm == 0.0:
            errors[name] = 0.0 if diff_norm == 0.0 else float("inf")
        else:
            errors[name] = float(diff_norm / ref_norm)
    return errors


def over_target(errors, target=2.0**-7):
    """Names of the tensors whose normalized error exceeds the target."""
    return sorted(name for name, error in errors.items() if not error <= target)
